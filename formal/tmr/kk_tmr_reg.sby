# Masking and repair of kk_tmr_reg with one copy driven free. The prove task is an
# unbounded proof (abc pdr); the cover task shows that a corrupted copy is reached.
# Run from the repository root, because the file paths are taken from the working folder.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 6
timeout 120

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D KK_TMR_FREE kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_reg_fv.sv --top kk_tmr_reg_fv
prep -top kk_tmr_reg_fv

[files]
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
formal/tmr/kk_tmr_reg_fv.sv
