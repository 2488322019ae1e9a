// Waivers for slang, one warning a line with its reason

// The macro models and the two FIFO forms are picked by parameters, so every
// build leaves some of them without an instance.
-Wno-unused-def

// Every unit takes the whole stream sideband and some ignore a field (the
// transforms count positions themselves, and bw_framer learns that a frame
// left from the unit posts). The AXI4-Lite protection inputs are ignored by
// the specification.
-Wno-unused-port
