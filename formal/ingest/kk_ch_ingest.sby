# Channel ingest kk_ch_ingest with zero suppression, for channel 0 of 8 with 512-byte regions.
# Front-end bytes, discard, clear, the suppress pair, the read pointer, staging reads and bank
# grants are free. The harness keeps its own packet, CRC-16 and commit pointer from the bytes that
# the ingest takes, a cycle after the port, and starts a packet at each length byte that the
# ingest stores, so hunt, skip and the fit test are left to the ingest.
#   pointer  unbounded (k-induction, depth 2): the commit pointer equals the reference in every
#            cycle. The reference moves only in the cycle after the second CRC byte of a good
#            packet, by L + 1, by KEEP + 1 when zero suppression shortens the packet and by 0
#            when it removes it, and goes to zero after a clear. The held pointer equals the
#            reference moved by a good packet whose second CRC byte was in the cycle before, even
#            when a clear in this cycle discards it.
#   bytes    unbounded (k-induction, depth 2): as pointer, and in the cycle after a good packet
#            every byte that it committed is found at its pointer with the value received there,
#            or KEEP at the length byte of a shortened packet. The byte is read from the open
#            word, a queued word or the last word written to its address on the bank port. The
#            pointer checked is a free value that the solver fixes. A queued word is assumed to
#            reach its bank no later than the cycle in which the channel completes a fifth word,
#            as "Write wait bound" in the kathakali-fel interface specification requires.
#   cover    depth 20 cycles: a removed packet, a shortened packet found in the open word, a word
#            completed again by a shortened packet found in the queue, and a whole packet found
#            in the bank, reached in steps 6, 8, 16 and 13.
# The lemmas of the harness tie its reference to the receive state, the CRC register and the
# suppression header of the ingest, so that both proofs close at depth 2.
# The three copies of every voted register share their input, clock and reset, and every copy is
# reset in step 0, so they hold the same value in every step. The script merges them. Masking of
# a corrupted copy is proved on each voted cell in the TMR proofs.
# kk_secded_dec is read from a stand-in, because the SystemVerilog front end of Yosys lacks
# $onehot. No word is upset here, and the harness asserts a zero syndrome on every word that the
# stand-in decodes, where it and the decoder agree.
# The shift that inserts a byte into the open word has undefined bits out of range, which are
# masked. The script sets every undefined bit free, so the proofs hold whatever value it takes.
# Run from the repository root.

[tasks]
pointer
bytes
cover

[options]
pointer: mode prove
pointer: depth 2
bytes: mode prove
bytes: depth 2
cover: mode cover
cover: depth 20
timeout 300

[engines]
pointer: smtbmc yices
bytes: smtbmc bitwuzla
cover: smtbmc yices

[script]
pointer: read_slang -G SCENARIO=0 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_tmr_fsm.sv kk_secded_enc.sv kk_secded_dec_clean.sv kk_ch_suppress.sv kk_ch_ingest.sv kk_ch_ingest_fv.sv --top kk_ch_ingest_fv
bytes: read_slang -G SCENARIO=1 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_tmr_fsm.sv kk_secded_enc.sv kk_secded_dec_clean.sv kk_ch_suppress.sv kk_ch_ingest.sv kk_ch_ingest_fv.sv --top kk_ch_ingest_fv
cover: read_slang -G SCENARIO=2 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_tmr_fsm.sv kk_secded_enc.sv kk_secded_dec_clean.sv kk_ch_suppress.sv kk_ch_ingest.sv kk_ch_ingest_fv.sv --top kk_ch_ingest_fv
setattr -unset keep w:*
prep -top kk_ch_ingest_fv
techmap t:$shiftx
setundef -anyseq
# repeated, because one merge can make more cells alike
opt_merge
opt_merge
opt_clean

[files]
rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_tmr_fsm.sv
rtl/kk_secded_enc.sv
formal/ingest/kk_secded_dec_clean.sv
rtl/kk_ch_suppress.sv
rtl/kk_ch_ingest.sv
formal/ingest/kk_ch_ingest_fv.sv
