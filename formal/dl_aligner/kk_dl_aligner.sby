# Lock and unlock bounds of kk_dl_aligner at lock count 3, unlock threshold 3 and a window of
# 8 frames, with free data bits and verdicts two cycles after each delivered frame. A frame is
# 9 cycles. Every state bit of the aligner and of the harness is reset, so a trace whose reset
# ends later is the same trace shifted, and the cycle counts below start in the first cycle
# after reset, which is step 1 of the proof.
#   lock        bounded, depth 38 cycles (4.2 frames): with exact headers at a free fixed offset
#               o, a lock happens by the cycle after the check of header lock_count - 1, cycle
#               (o + 72 * 2 + 7) / 8 + 1, which is at most 28 cycles (3.1 frames), and within
#               lock_count + 1 frames (cycle 36). The latest check is in step 37, the last step
#               of the depth.
#   lock_zero   bounded, depth 29 cycles (3.2 frames): as lock with zero codeword bits and a
#               lock count of 2, the lock is at offset o and not earlier. The lock then comes
#               by cycle (o + 72 + 7) / 8 + 1, at most 19 cycles (2.1 frames), and within 3
#               frames (cycle 27, checked in step 28). The smaller lock count keeps the task
#               within a quarter of its limit on a loaded two-core machine.
#   hold        unbounded (abc pdr): once locked, no bad verdict since the lock keeps the lock
#               and its offset, with free verdicts at any time.
#   lock_start  unbounded (abc pdr): every lock starts with an empty bad-frame history, no
#               verdict due and the phase one after the check of its header.
#   unlock      bounded, depth 70 cycles (7.8 frames): with every verdict bad, a lock lasts at
#               most 29 cycles (3.2 frames: threshold 3 frames and the two-cycle verdict),
#               inside the 8-frame window. A lock that lasted 30 cycles would fail by 30 cycles
#               after its start, so the depth checks every lock that starts by cycle 38. The
#               first lock at every offset can start by cycle 28, and by lock_start every later
#               lock starts in the same state as a first lock at its offset, so the depth covers
#               every lock. PDR does not close this property alone, because the history window
#               is not inductive by itself.
# The cover tasks show the 29-cycle lock and a lock held for 40 cycles.
# Run from the repository root.

[tasks]
lock
lock_zero
hold
lock_start
unlock
hold_cover
unlock_cover

[options]
lock: mode bmc
lock: depth 38
lock_zero: mode bmc
lock_zero: depth 29
hold: mode prove
lock_start: mode prove
unlock: mode bmc
unlock: depth 70
hold_cover: mode cover
hold_cover: depth 64
unlock_cover: mode cover
unlock_cover: depth 56
lock: timeout 600
lock_zero: timeout 600
hold: timeout 300
lock_start: timeout 300
unlock: timeout 600
hold_cover: timeout 300
unlock_cover: timeout 300

[engines]
lock: smtbmc yices
lock_zero: smtbmc yices
hold: abc pdr
lock_start: abc pdr
unlock: smtbmc yices
hold_cover: smtbmc yices
unlock_cover: smtbmc yices

[script]
lock: read_slang -G SCENARIO=0 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_dl_align_core.sv kk_dl_aligner.sv kk_dl_aligner_fv.sv --top kk_dl_aligner_fv
lock_zero: read_slang -G SCENARIO=0 -G ZERO_DATA=1 -G LOCK_COUNT=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_dl_align_core.sv kk_dl_aligner.sv kk_dl_aligner_fv.sv --top kk_dl_aligner_fv
hold: read_slang -G SCENARIO=1 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_dl_align_core.sv kk_dl_aligner.sv kk_dl_aligner_fv.sv --top kk_dl_aligner_fv
hold_cover: read_slang -G SCENARIO=1 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_dl_align_core.sv kk_dl_aligner.sv kk_dl_aligner_fv.sv --top kk_dl_aligner_fv
unlock: read_slang -G SCENARIO=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_dl_align_core.sv kk_dl_aligner.sv kk_dl_aligner_fv.sv --top kk_dl_aligner_fv
lock_start: read_slang -G SCENARIO=3 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_dl_align_core.sv kk_dl_aligner.sv kk_dl_aligner_fv.sv --top kk_dl_aligner_fv
unlock_cover: read_slang -G SCENARIO=2 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_dl_align_core.sv kk_dl_aligner.sv kk_dl_aligner_fv.sv --top kk_dl_aligner_fv
prep -top kk_dl_aligner_fv

[files]
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_dl_align_core.sv
rtl/kk_dl_aligner.sv
formal/dl_aligner/kk_dl_aligner_fv.sv
