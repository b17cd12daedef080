+incdir+rtl/include
rtl/common/sxb_ram_sp.v
rtl/common/sxb_secded_enc.v
rtl/common/sxb_secded_dec.v
-f dv/models/models.f
dv/tb/tb_ram_secded.sv
