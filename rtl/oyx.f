// Shipped build, run from the repository root
+incdir+rtl

// Packages
rtl/oyx_pkg.sv
rtl/oyx_wht_pkg.sv
rtl/oyx_aug_pkg.sv
rtl/oyx_dma_pkg.sv
rtl/oyx_qr_pkg.sv

// Shared blocks
rtl/oyx_reset_sync.sv
rtl/oyx_fifo.sv
rtl/oyx_ram_1r1w.sv

// Registers and jobs
rtl/oyx_regs_desc.sv
rtl/oyx_regs.sv
rtl/oyx_job_check.sv
rtl/oyx_job_offset.sv
rtl/oyx_job_hn.sv
rtl/oyx_job_iq.sv
rtl/oyx_job_banks.sv
rtl/oyx_job_wslot.sv
rtl/oyx_job.sv

// DMA
rtl/oyx_dma_pending.sv
rtl/oyx_dma_rd.sv
rtl/oyx_dma_wr.sv
rtl/oyx_dma.sv

// Whitening
rtl/oyx_wht_mul.sv
rtl/oyx_wht_mac.sv
rtl/oyx_wht_stage.sv
rtl/oyx_wht_stage_pair.sv
rtl/oyx_wht_factor_issue.sv
rtl/oyx_wht_factor_sums.sv
rtl/oyx_wht_factor_seq.sv
rtl/oyx_wht_factor.sv
rtl/oyx_wht_factor_operands.sv
rtl/oyx_wht_factor_exact.sv
rtl/oyx_wht_factor_ctx.sv
rtl/oyx_wht_factor_pair.sv
rtl/oyx_wht_fold.sv
rtl/oyx_wht.sv

// Augmented matrix
rtl/oyx_aug_rows.sv
rtl/oyx_aug_scale.sv
rtl/oyx_aug.sv

// Reciprocal unit
rtl/oyx_rsqrt_table.sv
rtl/oyx_rsqrt.sv

// QR engine and filter
rtl/oyx_qrd_mul.sv
rtl/oyx_qrd_lane.sv
rtl/oyx_qrd_chain.sv
rtl/oyx_qrd_seq.sv
rtl/oyx_qrd.sv
rtl/oyx_filt_tree.sv
rtl/oyx_filt_row.sv
rtl/oyx_filt.sv

// Filter store, equalizer and demapper
rtl/oyx_fbuf.sv
rtl/oyx_eq_mac.sv
rtl/oyx_eq_iqbuf.sv
rtl/oyx_eq_interp_lane.sv
rtl/oyx_eq_interp.sv
rtl/oyx_eq.sv
rtl/oyx_demap.sv

// Packing
rtl/oyx_pack.sv

// Top level
rtl/oyx_top.sv
