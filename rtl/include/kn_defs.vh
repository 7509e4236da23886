// Kalocsa-NPU shared definitions
`include "kn_params.vh"
`include "kn_codes.vh"
`include "kn_fields.vh"
`include "kn_regs.vh"
