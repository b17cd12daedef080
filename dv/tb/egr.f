+incdir+rtl/include
rtl/common/sxb_ram_sp.v
rtl/units/sxb_egr.v
rtl/units/sxb_egr_tx.v
rtl/units/sxb_egr_purge.v
-f dv/models/models.f
dv/checkers/sxb_egr_chk.sv
dv/tb/tb_egr.sv
