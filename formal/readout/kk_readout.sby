# Readout scheduler and staging engine (kk_readout) at 3 channels with 64-byte regions, free
# commit pointers, free shadow configuration, free double-bit errors on reads answered three
# cycles later, and a free record puller that keeps the handshake. The enable comes in step 1
# and every ninth step after (one frame), a burst is granted three cycles after its enable and
# completes at the fifth enable after that, 45 cycles later, and its record can leave from then.
#   safety         bounded, depth 60 cycles (6.7 frames), with channel, core and priority resets
#                  free: the read pointer moves only at completion, by exactly the burst length
#                  or to the commit pointer seen at the grant on a cut; every burst starts at the
#                  read pointer, which is where the last one ended, covers min(active burst,
#                  K - P) > 0 bytes and completes at the fifth enable; no channel has two bursts
#                  staging; one grant per enable; the active burst and count load at every
#                  enable outside a transfer and at no other time; the scheduler never
#                  disagrees, and the staging unit only in the cycle after a ring read with an
#                  error.
#   service        bounded, depth 48 cycles (5.3 frames), enabled channels, transfers of one
#                  burst and no resets: a channel that is eligible at an enable with room is
#                  granted by the third such enable (N = 3).
#   service_2      as service with transfers of up to 2 bursts, bound 5, depth 57 cycles (6.3
#                  frames).
#   service_3      as service with transfers of up to 3 bursts, bound 7, depth 66 cycles (7.3
#                  frames).
#                  With transfers of up to T bursts at 3 channels the bound is 2T + 1 enables
#                  with room, the grant included. While a channel waits, the transfer active
#                  when it became eligible goes on for at most T - 1 bursts, the third channel
#                  can take a fill burst and then start a transfer of its own, which goes on for
#                  at most T - 1 bursts, and the end of that transfer moves the round-robin
#                  pointer to the waiting channel. Each depth reaches the step at which the count
#                  can first pass its bound (steps 28, 47 and 65 for T = 1, 2 and 3). The worst
#                  case needs more enables than that, because a channel is not eligible while
#                  its burst stages, so a transfer goes on at most every fifth enable, and the
#                  worst case ends near enable 12 for T = 2 and enable 22 for T = 3.
#   records        bounded, depth 60 cycles (6.7 frames), 2 channels, no resets, every byte
#                  read holding its channel and region offset: held bursts leave in grant
#                  order, and the record of each carries exactly the bytes that its grant
#                  covers, from its start and with the values committed there, or is cut short
#                  and followed by a marker whose count reaches the commit pointer seen at the
#                  grant. With safety, each committed byte leaves in exactly one record, in
#                  order, or is counted by a marker. The first enable comes in step 2 here, so
#                  the first record can leave at step 47 and the second at step 56, and the
#                  depth checks the records of the bursts granted at the first two enables, as
#                  far as the puller takes them by step 59.
#   cover          depth 36, in the service setting: a channel granted at its third enable with
#                  room, so the bound is reached, every channel staging, a cut burst, and the
#                  staging unit disagreeing after a ring read with an error.
#   service_cover  depth 60, transfers of up to 2 bursts: a transfer goes on past its first
#                  burst while another channel waits, which first happens at step 58.
#   damage_cover   depth 58, in the service setting: the covers of cover, and a marker with
#                  reason 0x04 after a record damaged by a double-bit ring word. The first
#                  commit is seen at the second enable, so the first record can leave at step
#                  55 and its marker at step 56.
#   records_cover  depth 60, in the records setting: two records and a marker leave.
# kk_rd_ring is replaced by a stand-in whose outputs are cut, so the solver carries neither the
# 64 ring words nor their check bits, and the packet-start scan result is cut because it only
# carries packet offsets. A double-bit flag comes only with an error flag. Outside the records
# setting the ring's read data and error flags are otherwise free, so those proofs hold
# whatever the ring returns. In the records setting no ring word is upset: the error flags are
# assumed clear, because every ring word is written through the encoder, and each read returns
# the data half of the word last written at its index, which the harness keeps as the channel
# and region word of that write.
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

[options]
safety: mode bmc
safety: depth 60
service: mode bmc
service: depth 48
service_2: mode bmc
service_2: depth 57
service_3: mode bmc
service_3: depth 66
records: mode bmc
records: depth 60
records_cover: mode cover
records_cover: depth 60
service_cover: mode cover
service_cover: depth 60
cover: mode cover
cover: depth 36
damage_cover: mode cover
damage_cover: depth 58
safety: timeout 2400
service: timeout 2400
cover: timeout 1800
service_2: timeout 2400
service_3: timeout 2400
records: timeout 3600
records_cover: timeout 3600
service_cover: timeout 1800
damage_cover: timeout 2400

[engines]
safety: smtbmc bitwuzla
service: smtbmc bitwuzla
service_2: smtbmc bitwuzla
service_3: smtbmc bitwuzla
records: smtbmc bitwuzla
records_cover: smtbmc bitwuzla
service_cover: smtbmc yices
damage_cover: smtbmc yices
cover: smtbmc yices

[script]
safety: read_slang -G SCENARIO=0 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service: read_slang -G SCENARIO=1 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_2: read_slang -G SCENARIO=1 -G TRANSFER=2 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_cover: read_slang -G SCENARIO=1 -G TRANSFER=2 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
service_3: read_slang -G SCENARIO=1 -G TRANSFER=3 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
records: read_slang -G SCENARIO=2 -G CHANNELS=2 -G RING_ERRORS=0 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
records_cover: read_slang -G SCENARIO=2 -G CHANNELS=2 -G RING_ERRORS=0 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
cover: read_slang -G SCENARIO=1 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
damage_cover: read_slang -G SCENARIO=1 -G DAMAGE_COVER=1 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_rd_scan.sv kk_rd_ring_cut.sv kk_rd_head.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv
cutpoint w:u_dut.u_stage.scan_pkt_left
cutpoint w:u_dut.u_stage.u_ring.*_o
setattr -unset keep w:*
prep -top kk_readout_fv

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
