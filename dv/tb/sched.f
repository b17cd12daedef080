-f rtl/sxb_sched.f
dv/checkers/sxb_seq_chk.sv
dv/checkers/sxb_xpt_chk.sv
dv/checkers/sxb_progress_chk.sv
dv/model/sxb_ref_matcher.sv
dv/tb/tb_sched_core.sv
dv/tb/tb_sched.sv
