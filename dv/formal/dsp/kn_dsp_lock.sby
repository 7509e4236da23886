[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 13
prove: mode prove
prove: depth 20

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang --top kn_dsp_lock_formal kn_dsp_lock.v kn_dsp_lock_formal.sv
prep -top kn_dsp_lock_formal
flatten
memory_map
opt -full

[files]
${KN_RTL_DIR}/dsp/kn_dsp_lock.v
${KN_FORMAL_DIR}/kn_dsp_lock_formal.sv
