+incdir+rtl/include
rtl/common/sxb_ram_sp.v
rtl/common/sxb_secded_enc.v
rtl/common/sxb_secded_dec.v
-f dv/models/models.f
rtl/units/sxb_ing.v
rtl/units/sxb_voq_read.v
rtl/units/sxb_voq_queue.v
rtl/units/sxb_voq_ecc.v
rtl/units/sxb_voq_links.v
rtl/units/sxb_voq_mc.v
rtl/units/sxb_voq.v
dv/tb/tb_voq.sv
dv/checkers/sxb_ing_chk.sv
dv/checkers/sxb_voq_chk.sv
