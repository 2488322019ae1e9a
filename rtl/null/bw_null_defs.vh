// Solver operation kinds

`ifndef BW_NULL_DEFS_VH
`define BW_NULL_DEFS_VH

`define BW_NULL_KIND_W   3
`define BW_NULL_PIVOT    3'd0
`define BW_NULL_COLUMN   3'd1
`define BW_NULL_FORWARD  3'd2
`define BW_NULL_BACKWARD 3'd3
`define BW_NULL_QFORM    3'd4
`define BW_NULL_PFORM    3'd5
`define BW_NULL_OUTPUT   3'd6

`endif
