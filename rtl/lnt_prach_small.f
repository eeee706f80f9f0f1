+incdir+rtl
rtl/lnt_prach_pkg.sv
rtl/lnt_ifft_pkg.sv
rtl/lnt_zc_pkg.sv
rtl/lnt_fifo.sv
rtl/lnt_ram_sp.sv
rtl/lnt_ram_1r1w.sv
rtl/lnt_clk_gate.sv
rtl/lnt_rst_sync.sv
rtl/lnt_apb_clk_req.sv
rtl/lnt_beam_weights.sv
rtl/lnt_beam_lane.sv
rtl/lnt_beam.sv
rtl/lnt_buf_mux.sv
rtl/lnt_chol.sv
rtl/lnt_chol_column.sv
rtl/lnt_chol_mac.sv
rtl/lnt_chol_rsqrt.sv
rtl/lnt_chol_rsqrt_table.sv
rtl/lnt_chol_stream.sv
rtl/lnt_comb.sv
rtl/lnt_shift_plan.sv
rtl/lnt_corr_walk.sv
rtl/lnt_corr.sv
rtl/lnt_cov.sv
rtl/lnt_cov_lane.sv
rtl/lnt_cov_read.sv
rtl/lnt_desc_q.sv
rtl/lnt_det_quot.sv
rtl/lnt_det_plan.sv
rtl/lnt_det_metric.sv
rtl/lnt_det_noise.sv
rtl/lnt_det_rscan.sv
rtl/lnt_det_report.sv
rtl/lnt_det.sv
rtl/lnt_det_acc.sv
rtl/lnt_det_mult.sv
rtl/lnt_det_norm.sv
rtl/lnt_det_scan.sv
rtl/lnt_det_thresh.sv
rtl/lnt_det_zone.sv
rtl/lnt_ifft.sv
rtl/lnt_ifft_delay.sv
rtl/lnt_ifft_sdf.sv
rtl/lnt_ifft_swap.sv
rtl/lnt_ifft_tail.sv
rtl/lnt_ifft_twiddle.sv
rtl/lnt_ingress_row.sv
rtl/lnt_ingress_beam.sv
rtl/lnt_ingress_slice.sv
rtl/lnt_ingress_queue.sv
rtl/lnt_ingress_store.sv
rtl/lnt_ingress_result.sv
rtl/lnt_ingress.sv
rtl/lnt_occ_buf.sv
rtl/lnt_pwr.sv
rtl/lnt_regs.sv
rtl/lnt_regs_cmd.sv
rtl/lnt_regs_irq.sv
rtl/lnt_regs_weight.sv
rtl/lnt_regs_page.sv
rtl/lnt_rpt.sv
rtl/lnt_rpt_store.sv
rtl/lnt_rpt_wdata.sv
rtl/lnt_seq.sv
rtl/lnt_seq_job.sv
rtl/lnt_seq_pair.sv
rtl/lnt_seq_xf_pad.sv
rtl/lnt_white.sv
rtl/lnt_white_lane.sv
rtl/lnt_white_out.sv
rtl/lnt_zc.sv
rtl/lnt_zc_table.sv
rtl/lnt_prach_top.sv
