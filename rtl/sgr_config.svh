// Build configuration of the signal processor, overridden per build by the file lists.
`ifndef SGR_CONFIG_SVH
`define SGR_CONFIG_SVH

`ifndef SGR_NUM_RX
`define SGR_NUM_RX 16
`endif

`ifndef SGR_RANGE_MAX
`define SGR_RANGE_MAX 1024
`endif

`ifndef SGR_LIST_DEPTH
`define SGR_LIST_DEPTH 4096
`endif

`endif
