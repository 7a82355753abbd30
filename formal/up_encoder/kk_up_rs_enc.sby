# Every codeword of kk_up_rs_enc has zero syndrome at alpha^0 to alpha^3, with free data bytes
# and any codeword length, so the 13-byte codewords of the uplink are covered.
#   facts        field facts of kk_rs_step_fv, for every state and input (one cycle, free state)
#   steps        the step lemma from the facts, for every state and input (one cycle, free state)
#   prove_root0  zero syndrome at alpha^0, unbounded (k-induction), assuming the step lemma
#   prove_root1  the same at alpha^1
#   prove_root2  the same at alpha^2
#   prove_root3  the same at alpha^3
#   cover        a 13-byte codeword with non-zero parity
# Run from the repository root.

[tasks]
facts
steps
prove_root0 prove
prove_root1 prove
prove_root2 prove
prove_root3 prove
cover

[options]
facts: mode bmc
facts: depth 1
steps: mode bmc
steps: depth 1
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
facts: timeout 600
steps: timeout 300
prove: timeout 300
cover: timeout 300

[engines]
facts: abc bmc3
steps: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
facts: read_slang -D KK_RS_FREE -D KK_RS_FACTS kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
steps: read_slang -D KK_RS_FREE -D KK_RS_STEPS kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root0: read_slang -G ROOT_LOW=0 -G ROOT_HIGH=0 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root1: read_slang -G ROOT_LOW=1 -G ROOT_HIGH=1 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root2: read_slang -G ROOT_LOW=2 -G ROOT_HIGH=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root3: read_slang -G ROOT_LOW=3 -G ROOT_HIGH=3 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
cover: read_slang kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prep -top kk_up_rs_enc_fv

[files]
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_up_rs_enc.sv
formal/up_encoder/kk_rs_check_pkg.sv
formal/up_encoder/kk_rs_step_fv.sv
formal/up_encoder/kk_up_rs_enc_fv.sv
