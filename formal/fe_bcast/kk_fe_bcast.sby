# Configuration broadcast kk_fe_bcast at 2 channels, with free registers that hold while the unit
# is busy, free start and abort pulses, a free core reset at frame enables, a free bunch count,
# and frame enables every nine cycles from a free first one.
# Two register accesses are at least two frames apart, as slow-control requests are, so one
# launch write at most can land while a cut bit is held.
#   lines   unbounded (abc pdr): the lines change only in the cycle after an advance, an
#           unmasked line stays high while sending, every line is high while the unit neither
#           sends nor holds a cut bit, and the launch puts a start bit 0 on every masked line
#           and 1 on the others. The state stays legal, and the sent pulse comes only at an
#           advance.
#   send    unbounded (k-induction, depth 12): a send lasts less than 90 (M (R + 1) + R)
#           cycles for a message of M bytes and R repeats, and the engine stays in range. The
#           cycles in a send are tied to the bits sent, which closes the induction.
#   wait    unbounded (k-induction, depth 12): a start of mode 0 waits at most 108 cycles and
#           a cut bit is held for less than two frames. The wait is tied to the idle time and
#           the hold to the next advance.
# The three copies of every voted register share their input, clock and reset, so the script
# merges them. Masking of a corrupted copy is proved on each voted cell in the TMR proofs.
# Run from the repository root.

[tasks]
lines
send
wait

[options]
mode prove
send: depth 12
wait: depth 12
timeout 300

[engines]
lines: abc pdr
send: smtbmc yices
wait: smtbmc yices

[script]
lines: read_slang -G SCENARIO=0 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_tmr_fsm.sv kk_fe_bcast.sv kk_fe_bcast_fv.sv --top kk_fe_bcast_fv
send: read_slang -G SCENARIO=1 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_tmr_fsm.sv kk_fe_bcast.sv kk_fe_bcast_fv.sv --top kk_fe_bcast_fv
wait: read_slang -G SCENARIO=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_tmr_fsm.sv kk_fe_bcast.sv kk_fe_bcast_fv.sv --top kk_fe_bcast_fv
setattr -unset keep w:*
prep -top kk_fe_bcast_fv
flatten
opt_merge
opt_merge
opt_clean

[files]
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_tmr_fsm.sv
rtl/kk_fe_bcast.sv
formal/fe_bcast/kk_fe_bcast_fv.sv
