# Every codeword of kk_up_rs_enc has zero syndrome at alpha^0 to alpha^3 in the standard code and
# at alpha^0 to alpha^7 in FEC8, with free data bytes, any codeword length and the code free to
# change with the first bytes of a codeword.
#   facts_rootN  field facts of kk_rs_step_fv at alpha^N, for every state and input (one cycle)
#   steps_rootN  the step lemma at alpha^N from the facts, for every state and input (one cycle)
#   update_rootN the syndrome update of a cycle from the step lemma, for every state and input
#   prove_rootN  zero syndrome at alpha^N, unbounded (k-induction), assuming the update
#   cover        a 9-byte FEC8 codeword, and a 13-byte standard one after it
# Run from the repository root.

[tasks]
facts_root0 facts
facts_root1 facts
facts_root2 facts
facts_root3 facts
facts_root4 facts
facts_root5 facts
facts_root6 facts
facts_root7 facts
steps_root0 steps
steps_root1 steps
steps_root2 steps
steps_root3 steps
steps_root4 steps
steps_root5 steps
steps_root6 steps
steps_root7 steps
update_root0 update
update_root1 update
update_root2 update
update_root3 update
update_root4 update
update_root5 update
update_root6 update
update_root7 update
prove_root0 prove
prove_root1 prove
prove_root2 prove
prove_root3 prove
prove_root4 prove
prove_root5 prove
prove_root6 prove
prove_root7 prove
cover

[options]
facts: mode bmc
facts: depth 1
steps: mode bmc
steps: depth 1
update: mode bmc
update: depth 1
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16
facts: timeout 600
steps: timeout 600
update: timeout 600
prove: timeout 300
cover: timeout 300

[engines]
facts: smtbmc bitwuzla
steps: smtbmc bitwuzla
update: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
facts_root0: read_slang -D KK_RS_FREE -D KK_RS_FACTS -G ROOT_LOW=0 -G ROOT_HIGH=0 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
facts_root1: read_slang -D KK_RS_FREE -D KK_RS_FACTS -G ROOT_LOW=1 -G ROOT_HIGH=1 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
facts_root2: read_slang -D KK_RS_FREE -D KK_RS_FACTS -G ROOT_LOW=2 -G ROOT_HIGH=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
facts_root3: read_slang -D KK_RS_FREE -D KK_RS_FACTS -G ROOT_LOW=3 -G ROOT_HIGH=3 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
facts_root4: read_slang -D KK_RS_FREE -D KK_RS_FACTS -G ROOT_LOW=4 -G ROOT_HIGH=4 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
facts_root5: read_slang -D KK_RS_FREE -D KK_RS_FACTS -G ROOT_LOW=5 -G ROOT_HIGH=5 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
facts_root6: read_slang -D KK_RS_FREE -D KK_RS_FACTS -G ROOT_LOW=6 -G ROOT_HIGH=6 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
facts_root7: read_slang -D KK_RS_FREE -D KK_RS_FACTS -G ROOT_LOW=7 -G ROOT_HIGH=7 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
steps_root0: read_slang -D KK_RS_FREE -D KK_RS_STEPS -G ROOT_LOW=0 -G ROOT_HIGH=0 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
steps_root1: read_slang -D KK_RS_FREE -D KK_RS_STEPS -G ROOT_LOW=1 -G ROOT_HIGH=1 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
steps_root2: read_slang -D KK_RS_FREE -D KK_RS_STEPS -G ROOT_LOW=2 -G ROOT_HIGH=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
steps_root3: read_slang -D KK_RS_FREE -D KK_RS_STEPS -G ROOT_LOW=3 -G ROOT_HIGH=3 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
steps_root4: read_slang -D KK_RS_FREE -D KK_RS_STEPS -G ROOT_LOW=4 -G ROOT_HIGH=4 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
steps_root5: read_slang -D KK_RS_FREE -D KK_RS_STEPS -G ROOT_LOW=5 -G ROOT_HIGH=5 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
steps_root6: read_slang -D KK_RS_FREE -D KK_RS_STEPS -G ROOT_LOW=6 -G ROOT_HIGH=6 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
steps_root7: read_slang -D KK_RS_FREE -D KK_RS_STEPS -G ROOT_LOW=7 -G ROOT_HIGH=7 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
update_root0: read_slang -D KK_RS_FREE -D KK_RS_UPDATES -G ROOT_LOW=0 -G ROOT_HIGH=0 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
update_root1: read_slang -D KK_RS_FREE -D KK_RS_UPDATES -G ROOT_LOW=1 -G ROOT_HIGH=1 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
update_root2: read_slang -D KK_RS_FREE -D KK_RS_UPDATES -G ROOT_LOW=2 -G ROOT_HIGH=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
update_root3: read_slang -D KK_RS_FREE -D KK_RS_UPDATES -G ROOT_LOW=3 -G ROOT_HIGH=3 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
update_root4: read_slang -D KK_RS_FREE -D KK_RS_UPDATES -G ROOT_LOW=4 -G ROOT_HIGH=4 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
update_root5: read_slang -D KK_RS_FREE -D KK_RS_UPDATES -G ROOT_LOW=5 -G ROOT_HIGH=5 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
update_root6: read_slang -D KK_RS_FREE -D KK_RS_UPDATES -G ROOT_LOW=6 -G ROOT_HIGH=6 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
update_root7: read_slang -D KK_RS_FREE -D KK_RS_UPDATES -G ROOT_LOW=7 -G ROOT_HIGH=7 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root0: read_slang -G ROOT_LOW=0 -G ROOT_HIGH=0 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root1: read_slang -G ROOT_LOW=1 -G ROOT_HIGH=1 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root2: read_slang -G ROOT_LOW=2 -G ROOT_HIGH=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root3: read_slang -G ROOT_LOW=3 -G ROOT_HIGH=3 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root4: read_slang -G ROOT_LOW=4 -G ROOT_HIGH=4 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root5: read_slang -G ROOT_LOW=5 -G ROOT_HIGH=5 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root6: read_slang -G ROOT_LOW=6 -G ROOT_HIGH=6 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
prove_root7: read_slang -G ROOT_LOW=7 -G ROOT_HIGH=7 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_up_rs_enc.sv kk_rs_check_pkg.sv kk_rs_step_fv.sv kk_up_rs_enc_fv.sv --top kk_up_rs_enc_fv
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
