# Readout scheduler and staging engine (kk_readout) with free commit pointers, free shadow
# configuration, free double-bit errors on reads answered three cycles later, and a free record
# puller that keeps the handshake. The enable comes in step 1 and every ninth step after (one
# frame), a burst is granted three cycles after its enable and completes at the fifth enable
# after that, 45 cycles later, and its record can leave from then.
# The CI tasks run at the smallest size at which requests collide: 2 channels, 32-byte regions,
# bursts of at most 16 bytes, 4 queue entries and 32 ring words. The queue limit is then the
# room limit that binds. The tasks ending in _wide keep 3 channels (2 for records_wide), 64-byte
# regions, bursts up to the reset value of 128 bytes, 8 queue entries and 64 ring words, and run
# only in make formal-long. Their depths are those of the small tasks, except the service bounds
# of 3, 5 and 7 at 48, 57 and 66 cycles (5.3, 6.3 and 7.3 frames).
#   safety         bounded, depth 60 cycles (6.7 frames), with channel, core and priority resets
#                  free: the read pointer moves only at completion, by exactly the burst length
#                  or to the commit pointer seen at the grant on a cut; every burst starts at the
#                  read pointer, which is where the last one ended, covers min(active burst,
#                  K - P) > 0 bytes and completes at the fifth enable; no channel has two bursts
#                  staging; one grant per enable; the active burst and count load at every
#                  enable at which the channel is not in a transfer once that enable's core
#                  reset, a completing priority reset and step 1 of the grant rule have acted,
#                  and at no other time; every grant carries the burst size active after its
#                  enable's load, and leaves a started or resumed transfer active exactly while
#                  bursts of its count are left; the scheduler never disagrees, and the staging
#                  unit only in the cycle after a ring read with an error. Every channel-reset
#                  marker is pending from its clear until it is taken, lowest channel first, and
#                  counts K - P of each clear since it was last taken, with K the channel's held
#                  pointer at the clear. With these properties bitwuzla took 312 s of processor
#                  time and abc bmc3 1390 s.
#   service        bounded, enabled channels, transfers of one burst and no resets: a channel
#                  that is eligible at an enable with room is granted by the second such enable
#                  (bound 2), depth 30 cycles (3.3 frames).
#   service_2      as service with transfers of up to 2 bursts, bound 3, depth 39 cycles (4.3
#                  frames).
#   service_3      as service with transfers of up to 3 bursts, bound 4, depth 48 cycles (5.3
#                  frames).
#                  With transfers of up to T bursts at C channels the bound is (C - 1) T + 1
#                  enables with room, the grant included. A commit is first seen at the enable
#                  of step 10, so a count can first pass bound B at step 10 + 9 B, and each
#                  depth ends one step after that (steps 29, 38 and 47).
#   records        bounded, depth 60 cycles (6.7 frames), no resets, every byte read holding its
#                  channel and region offset: held bursts leave in grant order, and the record
#                  of each carries exactly the bytes that its grant covers, from its start and
#                  with the values committed there, or is cut short and followed by a marker
#                  whose count reaches the commit pointer seen at the grant. With safety, each
#                  committed byte leaves in exactly one record, in order, or is counted by a
#                  marker. The first enable comes in step 2 here, so the first record can leave
#                  at step 47 and the second at step 56, and the depth checks the records of the
#                  bursts granted at the first two enables, as far as the puller takes them by
#                  step 59.
#   cover          depth 36 cycles (4 frames), in the service setting: a channel granted at its
#                  last enable with room within the bound, every channel staging, a cut burst,
#                  and the staging unit disagreeing after a ring read with an error.
#   service_cover  depth 60 cycles (6.7 frames), transfers of up to 2 bursts: a transfer goes
#                  on past its first burst while another channel waits, which first happens at
#                  step 58. Covers are checked from step 50 on.
#   damage_cover   depth 58 cycles (6.4 frames), in the service setting: the covers of cover,
#                  and a marker with reason 0x04 after a record damaged by a double-bit ring
#                  word. The first commit is seen at the second enable, so the first record can
#                  leave at step 55 and its marker at step 56. Covers are checked from step 54
#                  on.
#   records_cover  depth 60 cycles (6.7 frames), in the records setting: two records and a
#                  marker leave. The second record first leaves at step 56, and covers are
#                  checked from step 56 on.
# kk_rd_ring is replaced by a stand-in whose outputs are cut, so the solver carries neither the
# ring words nor their check bits, and the packet-start scan result is cut because it only
# carries packet offsets. A double-bit flag comes only with an error flag. Outside the records
# setting the ring's read data and error flags are otherwise free, so those proofs hold
# whatever the ring returns. In the records setting no ring word is upset: the error flags are
# assumed clear, because every ring word is written through the encoder, and each read returns
# the data half of the word last written at its index, which the harness keeps as the channel
# and region word of that write.
# The three copies of every voted register share their input, clock and reset, and every
# copy is reset in step 0, so they hold the same value in every step. The script merges them
# to cut the state the solver carries to a third. Masking of a corrupted copy is proved on each
# voted cell in the TMR proofs.
# The records task hands abc its assumptions back as separate outputs (unfold -s), so that the
# sequential sweep (scorr -c) merges signals that are equal only under them, and folds them
# again. At the small size this left 1163 of 1501 flops and 14268 of 29772 and nodes. bmc3 uses
# glucose (-g), which was faster than its default solver on the late steps before the sweep.
# records passed in 1141 s with 725 s of processor time on two loaded cores, so it stays outside
# CI. records_cover reached the same covers at step 56 with boolector in 247 s of processor time
# and with yices in 293 s, on the same two loaded cores.
# Run from the repository root.

[tasks]
safety
service
service_2
service_3
records
cover
service_cover
damage_cover
records_cover
safety_wide
service_wide
service_2_wide
service_3_wide
records_wide
cover_wide
service_cover_wide
damage_cover_wide
records_cover_wide

[options]
safety: mode bmc
safety: depth 60
service: mode bmc
service: depth 30
service_2: mode bmc
service_2: depth 39
service_3: mode bmc
service_3: depth 48
records: mode bmc
records: depth 60
cover: mode cover
cover: depth 36
service_cover: mode cover
service_cover: depth 60
service_cover: skip 50
damage_cover: mode cover
damage_cover: depth 58
damage_cover: skip 54
records_cover: mode cover
records_cover: depth 60
records_cover: skip 56
safety_wide: mode bmc
safety_wide: depth 60
service_wide: mode bmc
service_wide: depth 48
service_2_wide: mode bmc
service_2_wide: depth 57
service_3_wide: mode bmc
service_3_wide: depth 66
records_wide: mode bmc
records_wide: depth 60
cover_wide: mode cover
cover_wide: depth 36
service_cover_wide: mode cover
service_cover_wide: depth 60
damage_cover_wide: mode cover
damage_cover_wide: depth 58
records_cover_wide: mode cover
records_cover_wide: depth 60
safety: timeout 2400
service: timeout 2400
service_2: timeout 2400
service_3: timeout 2400
records: timeout 3600
cover: timeout 1800
service_cover: timeout 1800
damage_cover: timeout 2400
records_cover: timeout 3600
safety_wide: timeout 2400
service_wide: timeout 2400
service_2_wide: timeout 2400
service_3_wide: timeout 2400
records_wide: timeout 3600
cover_wide: timeout 1800
service_cover_wide: timeout 1800
damage_cover_wide: timeout 2400
records_cover_wide: timeout 3600

[engines]
safety: smtbmc bitwuzla
service: abc bmc3
service_2: abc bmc3
service_3: abc bmc3
records: abc unfold -s; scorr -c; fold; dc2; bmc3 -g
cover: smtbmc yices
service_cover: smtbmc yices
damage_cover: smtbmc yices
records_cover: smtbmc boolector
safety_wide: smtbmc bitwuzla
service_wide: smtbmc bitwuzla
service_2_wide: smtbmc bitwuzla
service_3_wide: smtbmc bitwuzla
records_wide: smtbmc bitwuzla
cover_wide: smtbmc yices
service_cover_wide: smtbmc yices
damage_cover_wide: smtbmc yices
records_cover_wide: smtbmc yices

[script]
safety: read_slang -G SCENARIO=0 -D KK_STAGE_BURSTS=4 -D KK_RING_WORDS=32 -G CHANNELS=2 -G REGION=32 -G MAX_BURST=16 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service: read_slang -G SCENARIO=1 -D KK_STAGE_BURSTS=4 -D KK_RING_WORDS=32 -G CHANNELS=2 -G REGION=32 -G MAX_BURST=16 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_2: read_slang -G SCENARIO=1 -G TRANSFER=2 -D KK_STAGE_BURSTS=4 -D KK_RING_WORDS=32 -G CHANNELS=2 -G REGION=32 -G MAX_BURST=16 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_3: read_slang -G SCENARIO=1 -G TRANSFER=3 -D KK_STAGE_BURSTS=4 -D KK_RING_WORDS=32 -G CHANNELS=2 -G REGION=32 -G MAX_BURST=16 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
records: read_slang -G SCENARIO=2 -G RING_ERRORS=0 -D KK_STAGE_BURSTS=4 -D KK_RING_WORDS=32 -G CHANNELS=2 -G REGION=32 -G MAX_BURST=16 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
cover: read_slang -G SCENARIO=1 -D KK_STAGE_BURSTS=4 -D KK_RING_WORDS=32 -G CHANNELS=2 -G REGION=32 -G MAX_BURST=16 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_cover: read_slang -G SCENARIO=1 -G TRANSFER=2 -D KK_STAGE_BURSTS=4 -D KK_RING_WORDS=32 -G CHANNELS=2 -G REGION=32 -G MAX_BURST=16 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
damage_cover: read_slang -G SCENARIO=1 -G DAMAGE_COVER=1 -D KK_STAGE_BURSTS=4 -D KK_RING_WORDS=32 -G CHANNELS=2 -G REGION=32 -G MAX_BURST=16 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
records_cover: read_slang -G SCENARIO=2 -G RING_ERRORS=0 -D KK_STAGE_BURSTS=4 -D KK_RING_WORDS=32 -G CHANNELS=2 -G REGION=32 -G MAX_BURST=16 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
safety_wide: read_slang -G SCENARIO=0 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_wide: read_slang -G SCENARIO=1 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_2_wide: read_slang -G SCENARIO=1 -G TRANSFER=2 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_3_wide: read_slang -G SCENARIO=1 -G TRANSFER=3 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
records_wide: read_slang -G SCENARIO=2 -G CHANNELS=2 -G RING_ERRORS=0 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
cover_wide: read_slang -G SCENARIO=1 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_cover_wide: read_slang -G SCENARIO=1 -G TRANSFER=2 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
damage_cover_wide: read_slang -G SCENARIO=1 -G DAMAGE_COVER=1 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
records_cover_wide: read_slang -G SCENARIO=2 -G CHANNELS=2 -G RING_ERRORS=0 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
cutpoint w:u_dut.u_stage.scan_pkt_left
cutpoint w:u_dut.u_stage.u_ring.*_o
setattr -unset keep w:*
prep -top kk_readout_fv
# repeated, because one merge can make more cells alike
opt_merge
opt_merge
opt_clean

[files]
rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_rd_scan.sv
formal/readout/kk_rd_ring_cut.sv
rtl/kk_rd_head.sv
rtl/kk_rd_sched.sv
rtl/kk_rd_stage.sv
rtl/kk_readout.sv
formal/readout/kk_readout_fv.sv
