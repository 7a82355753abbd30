# Readout scheduler and staging engine (kk_readout) at 3 channels with 64-byte regions, free
# commit pointers, free shadow configuration, free double-bit errors on reads answered three
# cycles later, and a free record puller that keeps the handshake. The enable comes every nine
# cycles, so a burst is granted at an enable plus 3 and completes 45 cycles later, and the first
# burst to resume from a completed one is granted near cycle 57.
#   safety   bounded, depth 60, with channel, core and priority resets free: the read pointer
#            moves only at completion, by exactly the burst length or to the commit pointer seen
#            at the grant on a cut; every burst starts at the read pointer, which is where the
#            last one ended, covers min(active burst, K - P) > 0 bytes and completes at the
#            fifth enable; no channel has two bursts staging; one grant per enable; the active
#            burst and count load at every enable outside a transfer and at no other time.
#   service  bounded, depth 48, enabled channels, transfers of one burst and no resets: a
#            channel that is eligible at an enable with a free staging slot is granted by the
#            third such enable (N = 3). With one burst per transfer no transfer stays active, so
#            every grant is a round-robin pick and at most N - 1 other channels come first.
#            Longer transfers let the active channel take every free slot for its whole count
#            when the puller is slow, so their service is left to simulation.
#   cover    depth 36, in the service setting: a channel granted at its third free-slot
#            enable, so the bound is reached, three bursts staging at once and a cut burst.
# The SEC-DED decoders and the packet-start scan result only carry payload and packet offsets,
# so they are cut to free values, which keeps the model small.
# Run from the repository root.

[tasks]
safety
service
cover

[options]
safety: mode bmc
safety: depth 60
service: mode bmc
service: depth 48
cover: mode cover
cover: depth 36
safety: timeout 1200
service: timeout 1200
cover: timeout 600

[engines]
safety: smtbmc bitwuzla
service: smtbmc bitwuzla
cover: smtbmc yices

[script]
safety: read_slang -G SCENARIO=0 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_secded_enc.sv kk_secded_dec.sv kk_rd_scan.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv --blackboxed-module kk_secded_dec
service: read_slang -G SCENARIO=1 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_secded_enc.sv kk_secded_dec.sv kk_rd_scan.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv --blackboxed-module kk_secded_dec
cover: read_slang -G SCENARIO=1 kk_pkg.sv kk_secded_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_secded_enc.sv kk_secded_dec.sv kk_rd_scan.sv kk_rd_sched.sv kk_rd_stage.sv kk_readout.sv kk_readout_fv.sv --top kk_readout_fv --blackboxed-module kk_secded_dec
cutpoint -blackbox
cutpoint w:u_dut.u_stage.scan_pkt_left
setattr -unset keep w:*
prep -top kk_readout_fv

[files]
rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_secded_enc.sv
rtl/kk_secded_dec.sv
rtl/kk_rd_scan.sv
rtl/kk_rd_sched.sv
rtl/kk_rd_stage.sv
rtl/kk_readout.sv
formal/readout/kk_readout_fv.sv
