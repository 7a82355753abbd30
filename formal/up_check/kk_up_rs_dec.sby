# Zero syndrome on success of the decoding core kk_up_rs_dec. The frame checked has its word 0
# in the first cycle after reset (step 1), or nine cycles later behind a frame in the other code
# whose bytes and header are free. Each frame is solved 19 cycles after its word 0 in its own
# code, and no clear comes. The received codewords of the checked frame are the zero codeword
# plus free error symbols at free distinct positions (a zero value leaves its symbol correct),
# and its header is free. Every task is bounded and checks only the step of the checked result
# (step 43, or 52 behind another frame), where it asserts that the result comes. Within t
# symbols of the zero codeword the result must be that codeword, flagged correctable, with the
# count of changed symbols, which implies a zero syndrome. With free bytes, every codeword
# flagged correctable must have zero syndrome at alpha^0 to alpha^(2t - 1), computed here from
# the field definition.
#   standard_after  one error symbol in each codeword, standard code, behind an FEC8 frame
#   fec8_after      one error symbol in each codeword, FEC8, behind a standard frame
#   cover           two corrected symbols in codeword A, standard code
#   standard        as standard_after from reset
#   fec8            as fec8_after from reset
#   standard_two    two error symbols in codeword A, standard code (t errors)
#   fec8_four       four error symbols in codeword A, FEC8 (t errors)
#   free_rootN      codeword A received as free bytes, standard code, zero syndrome at
#                   alpha^N: the property itself, for any received word
# A received word that is a nonzero codeword plus errors gives the same syndromes as the errors
# alone, because the syndromes are linear in the received bytes, and the solver and the search
# see nothing else, so its result differs only by that codeword. That step, a third frame in
# flight, a clear, and received words beyond one error per codeword in CI are left to the
# core's own a_codeword and a_corrected assertions in simulation.
# Run from the repository root.

[tasks]
standard
fec8
standard_after after
fec8_after after
standard_two
fec8_four
free_root0 free
free_root1 free
free_root2 free
free_root3 free
cover

[options]
standard: mode bmc
fec8: mode bmc
standard_two: mode bmc
fec8_four: mode bmc
free: mode bmc
after: mode bmc
cover: mode cover
~after: depth 44
~after: skip 43
after: depth 53
after: skip 52
standard: timeout 600
fec8: timeout 600
after: timeout 600
standard_two: timeout 3600
fec8_four: timeout 3600
free: timeout 3600
cover: timeout 600

[engines]
smtbmc bitwuzla

[script]
standard: read_slang -G CODE=0 -G ERRORS=1 -G DAMAGED=3 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
fec8: read_slang -G CODE=1 -G ERRORS=1 -G DAMAGED=3 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
standard_after: read_slang -G CODE=0 -G PREVIOUS=1 -G ERRORS=1 -G DAMAGED=3 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
fec8_after: read_slang -G CODE=1 -G PREVIOUS=1 -G ERRORS=1 -G DAMAGED=3 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
standard_two: read_slang -G CODE=0 -G ERRORS=2 -G DAMAGED=1 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
fec8_four: read_slang -G CODE=1 -G ERRORS=4 -G DAMAGED=1 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
free_root0: read_slang -G CODE=0 -G RECEIVED=1 -G DAMAGED=1 -G ROOT_LOW=0 -G ROOT_HIGH=0 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
free_root1: read_slang -G CODE=0 -G RECEIVED=1 -G DAMAGED=1 -G ROOT_LOW=1 -G ROOT_HIGH=1 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
free_root2: read_slang -G CODE=0 -G RECEIVED=1 -G DAMAGED=1 -G ROOT_LOW=2 -G ROOT_HIGH=2 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
free_root3: read_slang -G CODE=0 -G RECEIVED=1 -G DAMAGED=1 -G ROOT_LOW=3 -G ROOT_HIGH=3 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
cover: read_slang -G CODE=0 -G ERRORS=2 -G DAMAGED=1 kk_pkg.sv kk_gf_inverse_pkg.sv kk_gf_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_rs_syndrome.sv kk_up_ribm.sv kk_up_chien.sv kk_up_rs_dec.sv kk_rs_check_pkg.sv kk_up_rs_dec_fv.sv --top kk_up_rs_dec_fv
prep -top kk_up_rs_dec_fv

[files]
rtl/kk_pkg.sv
rtl/kk_gf_inverse_pkg.sv
rtl/kk_gf_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_up_rs_syndrome.sv
rtl/kk_up_ribm.sv
rtl/kk_up_chien.sv
rtl/kk_up_rs_dec.sv
formal/up_encoder/kk_rs_check_pkg.sv
formal/up_check/kk_up_rs_dec_fv.sv
