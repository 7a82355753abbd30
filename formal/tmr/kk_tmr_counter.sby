# Masking and repair of kk_tmr_counter with one copy driven free, for a saturating and a
# wrapping counter. The prove tasks are unbounded proofs (abc pdr); the cover tasks show
# that a corrupted copy and the limit are reached.
# Run from the repository root, because the file paths are taken from the working folder.

[tasks]
saturate_prove saturate prove
saturate_cover saturate cover
wrap_prove wrap prove
wrap_cover wrap cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 120

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
saturate: read_slang -D KK_TMR_FREE -G SATURATE=1 -G MAX_VALUE=11 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_tmr_counter_fv.sv --top kk_tmr_counter_fv
wrap: read_slang -D KK_TMR_FREE -G SATURATE=0 -G MAX_VALUE=9 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_tmr_counter_fv.sv --top kk_tmr_counter_fv
prep -top kk_tmr_counter_fv

[files]
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
formal/tmr/kk_tmr_counter_fv.sv
