# Clock-phase monitor kk_clk_mon with its synchronizer, free settings and commands, and frame
# enables every nine cycles as the frame timer gives them.
#   spacing   unbounded (abc pdr): with the edge monitor running from the first frame and every
#             rising edge of the input 8 to 10 samples after the one before it (the first
#             within 10 samples of the start), no missing, doubled or early edge is counted and
#             the fault alarm stays clear.
#   bins      unbounded (k-induction, depth 4), the histogram kk_clk_mon_hist alone: with any edges in the
#             frames that run the edge monitor, any settings at frame boundaries and W of 0 to 2,
#             no bin of an open window exceeds 2^W and no held bin exceeds 2^W of its held window.
# Run from the repository root.

[tasks]
spacing
bins

[options]
mode prove
bins: depth 4
timeout 300

[engines]
spacing: abc pdr
bins: smtbmc yices

[script]
spacing: read_slang -G SCENARIO=0 kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_sync_tmr.sv kk_clk_mon_hist.sv kk_clk_mon.sv kk_clk_mon_fv.sv --top kk_clk_mon_fv
bins: read_slang kk_pkg.sv kk_tmr_copy.sv kk_tmr_reg.sv kk_tmr_counter.sv kk_clk_mon_hist.sv kk_clk_mon_hist_fv.sv --top kk_clk_mon_hist_fv
spacing: prep -top kk_clk_mon_fv
bins: prep -top kk_clk_mon_hist_fv

[files]
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_sync_tmr.sv
rtl/kk_clk_mon_hist.sv
rtl/kk_clk_mon.sv
formal/clk_mon/kk_clk_mon_fv.sv
formal/clk_mon/kk_clk_mon_hist_fv.sv
