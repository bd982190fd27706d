`ifndef LIA_DEFINES_SVH
`define LIA_DEFINES_SVH

`ifndef LIA_NUM_SLICES
`define LIA_NUM_SLICES 7
`endif

`ifndef LIA_NUM_CFEBS
`define LIA_NUM_CFEBS 7
`endif

`endif
