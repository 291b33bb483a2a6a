// Khanka-NVMe design files
kh_pkg.sv
-F common/kh_common.f
regs/kh_regs.sv
regs/kh_regs_bar.sv
regs/kh_regs_ctrl.sv
regs/kh_regs_fw.sv
regs/kh_regs_field.sv
regs/kh_regs_ptr.sv
pm/kh_pm.sv
sqarb/kh_sqarb.sv
sqarb/kh_sqarb_arb.sv
sqarb/kh_sqarb_fetch.sv
cmdctx/kh_cmdctx.sv
cmdctx/kh_cmdctx_abort.sv
cmdctx/kh_cmdctx_cid.sv
cmdctx/kh_cmdctx_cpl.sv
cmdctx/kh_cmdctx_ctx.sv
cmdctx/kh_cmdctx_entry.sv
cmdctx/kh_cmdctx_event.sv
cmdctx/kh_cmdctx_fw.sv
cmdctx/kh_cmdctx_mjob.sv
cmdctx/kh_cmdctx_retire.sv
cmdctx/kh_cmdctx_tags.sv
cmdctx/kh_cmdctx_tagq.sv
cmdctx/kh_cmdctx_walk.sv
ptrwalk/kh_ptrwalk_defs_pkg.sv
ptrwalk/kh_ptrwalk.sv
ptrwalk/kh_ptrwalk_list.sv
ptrwalk/kh_ptrwalk_prp_lane.sv
ptrwalk/kh_ptrwalk_queue.sv
ptrwalk/kh_ptrwalk_rows.sv
ptrwalk/kh_ptrwalk_walker.sv
dmard/kh_dmard.sv
dmard/kh_dmard_align.sv
dmard/kh_dmard_issue.sv
dmard/kh_dmard_reorder.sv
dmard/kh_dmard_segq.sv
dmawr/kh_dmawr.sv
dmawr/kh_dmawr_align.sv
dmawr/kh_dmawr_plan.sv
dmawr/kh_dmawr_trk.sv
buf/kh_buf.sv
buf/kh_buf_alloc.sv
buf/kh_buf_axi.sv
buf/kh_buf_regs.sv
buf/kh_buf_rport.sv
buf/kh_buf_retq.sv
buf/kh_buf_wport.sv
buf/kh_buf_xbar.sv
pi/kh_pi.sv
pi/kh_pi_chk.sv
pi/kh_pi_crc.sv
pi/kh_pi_out.sv
pi/kh_pi_pack.sv
pi/kh_pi_rd.sv
pi/kh_pi_wr.sv
media/kh_media.sv
media/kh_media_alloc.sv
media/kh_media_fill.sv
media/kh_media_ctx.sv
media/kh_media_issue.sv
media/kh_media_ops.sv
media/kh_media_out.sv
media/kh_media_regs.sv
media/kh_media_sts.sv
cpl/kh_cpl.sv
cpl/kh_cpl_post.sv
irq/kh_irq.sv
irq/kh_irq_msgq.sv
kh_nvme.sv
