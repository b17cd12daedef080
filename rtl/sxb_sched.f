+incdir+rtl/include
rtl/common/sxb_ram_sp.v
rtl/common/sxb_secded_enc.v
rtl/common/sxb_secded_dec.v
rtl/units/sxb_bk_node.v
rtl/units/sxb_bk_prefix.v
rtl/units/sxb_tile.v
rtl/units/sxb_garb.v
rtl/units/sxb_aarb.v
rtl/units/sxb_xpt_phase.v
rtl/units/sxb_xpt_col.v
rtl/units/sxb_xpt_row.v
rtl/units/sxb_xpt.v
rtl/units/sxb_seq_adm.v
rtl/units/sxb_seq_col.v
rtl/units/sxb_seq_pick.v
rtl/units/sxb_seq_sum.v
rtl/units/sxb_seq.v
rtl/units/sxb_seq_flush.v
