# Frame finder kk_up_find on the loopback source, with free header words, free activity and
# frame enables every nine cycles as the frame timer gives them. The source holds while the unit
# is active, and the unit is never active in the first cycle after reset, as in kk_up_check.
#   lock      unbounded (abc pdr): hunting in an active cycle t1 with exact headers in cycles
#             t1, t1 + 9, t1 + 18 and t1 + 27 and active through t1 + 27, the finder is locked
#             in cycle t1 + 28, whatever the other words hold.
#   exact     unbounded (abc pdr): a word that is not an exact header never locks, and every
#             lock follows exact headers in its cycle and 9, 18 and 27 cycles before, all while
#             hunting, at the phase of the lock.
#   unlock    unbounded (abc pdr): every unlock comes with a header near neither, at the locked
#             phase, after three such headers 9, 18 and 27 cycles before, locked throughout.
#   cover     depth 72 cycles (8 frames): a lock that takes the fourth header, and an unlock.
# Run from the repository root.

[tasks]
lock
exact
unlock
cover

[options]
lock: mode prove
exact: mode prove
unlock: mode prove
cover: mode cover
cover: depth 72
timeout 300

[engines]
lock: abc pdr
exact: abc pdr
unlock: abc pdr
cover: smtbmc yices

[script]
lock: read_slang -G SCENARIO=0 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_find.sv kk_up_find_fv.sv --top kk_up_find_fv
exact: read_slang -G SCENARIO=1 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_find.sv kk_up_find_fv.sv --top kk_up_find_fv
unlock: read_slang -G SCENARIO=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_find.sv kk_up_find_fv.sv --top kk_up_find_fv
cover: read_slang -G SCENARIO=3 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_up_find.sv kk_up_find_fv.sv --top kk_up_find_fv
prep -top kk_up_find_fv

[files]
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_up_find.sv
formal/up_check/kk_up_find_fv.sv
