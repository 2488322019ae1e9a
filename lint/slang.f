// Waivers for slang, one warning a line with its reason

// The macro models and the two FIFO forms are picked by parameters, so every
// build leaves some of them without an instance.
-Wno-unused-def
