[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top kn_dsp_lock_formal kn_dsp_lock.v kn_dsp_lock_formal.sv
prep -top kn_dsp_lock_formal
flatten
memory_map
opt -full

[files]
${KN_RTL_DIR}/dsp/kn_dsp_lock.v
${KN_FORMAL_DIR}/kn_dsp_lock_formal.sv
