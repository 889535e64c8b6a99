// Shared by the property files of dv/formal
`ifndef HEK_PROPS_SVH
`define HEK_PROPS_SVH

// The proofs see no unknown values, and their reader has no $isunknown.
`ifdef FORMAL
`define HEK_UNKNOWN(value) 1'b0
`else
`define HEK_UNKNOWN(value) $isunknown(value)
`endif

`endif
