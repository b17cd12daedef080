+incdir+rtl/include
rtl/common/sxb_ram_sp.v
rtl/units/sxb_csr_stats.v
rtl/units/sxb_csr_grp.v
rtl/units/sxb_csr.v
-f dv/models/models.f
dv/checkers/sxb_csr_chk.sv
dv/tb/tb_csr.sv
