+incdir+rtl/include
rtl/units/sxb_bk_node.v
rtl/units/sxb_bk_prefix.v
rtl/units/sxb_garb.v
rtl/units/sxb_aarb.v
rtl/units/sxb_tile.v
rtl/units/sxb_xpt_phase.v
rtl/units/sxb_xpt_col.v
rtl/units/sxb_xpt_row.v
rtl/units/sxb_xpt.v
dv/checkers/sxb_xpt_chk.sv
dv/checkers/sxb_progress_chk.sv
dv/tb/tb_xpt_smoke.sv
