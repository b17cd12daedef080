-f rtl/sxb_sched.f
rtl/units/sxb_param_check.v
rtl/units/sxb_ing.v
rtl/units/sxb_voq_read.v
rtl/units/sxb_voq_queue.v
rtl/units/sxb_voq_ecc.v
rtl/units/sxb_voq_links.v
rtl/units/sxb_voq.v
rtl/units/sxb_xbar.v
rtl/units/sxb_egr.v
rtl/units/sxb_csr_grp.v
rtl/units/sxb_csr_stats.v
rtl/units/sxb_csr.v
rtl/units/sxb_top.v
rtl/units/sxb_egr_tx.v
rtl/units/sxb_egr_purge.v
rtl/units/sxb_voq_mc.v
