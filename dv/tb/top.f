+incdir+dv/tb
-f rtl/sxb.f
-f dv/models/models.f
dv/checkers/sxb_csr_chk.sv
dv/checkers/sxb_egr_chk.sv
dv/checkers/sxb_ing_chk.sv
dv/checkers/sxb_seq_chk.sv
dv/checkers/sxb_voq_chk.sv
dv/checkers/sxb_xbar_chk.sv
dv/checkers/sxb_xpt_chk.sv
dv/checkers/sxb_progress_chk.sv
+define+SXB_REF_MATCHER
dv/model/sxb_ref_matcher.sv
dv/bfm/sxb_axis_source.sv
dv/bfm/sxb_axis_sink.sv
dv/bfm/sxb_apb_master.sv
dv/model/sxb_ref_scoreboard.sv
dv/tb/tb_top.sv
