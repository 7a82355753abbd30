+incdir+dv/unit
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_dl_align_core.sv
rtl/kk_dl_aligner.sv
formal/dl_aligner/kk_dl_aligner_sva.sv
dv/unit/tb_dl_ref_pkg.sv
dv/unit/tb_dl_aligner.sv
