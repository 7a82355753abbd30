# Masking and repair of kk_tmr_fsm (five states in three bits) with one copy driven free,
# and illegal states flagged and left for the reset state. The prove task is an unbounded
# proof (abc pdr); the cover task shows that a corrupted copy and an illegal state are reached.
# Run from the repository root, because the file paths are taken from the working folder.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8
timeout 120

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D KK_TMR_FREE kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_fsm.sv kk_tmr_fsm_fv.sv --top kk_tmr_fsm_fv
prep -top kk_tmr_fsm_fv

[files]
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_fsm.sv
formal/tmr/kk_tmr_fsm_fv.sv
