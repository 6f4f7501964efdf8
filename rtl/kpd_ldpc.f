rtl/common/kpd_fifo.v
rtl/common/kpd_ram_sp.v
rtl/common/kpd_ram_1r1w.v
rtl/ldpc/kpd_ldpc_cfg_count.v
rtl/ldpc/kpd_ldpc_cfg_fifo.v
rtl/ldpc/kpd_ldpc_cfg.v
rtl/ldpc/kpd_ldpc_job_div.v
rtl/ldpc/kpd_ldpc_job_lift.v
rtl/ldpc/kpd_ldpc_job_derive.v
rtl/ldpc/kpd_ldpc_job.v
rtl/ldpc/kpd_ldpc_rx_bank.v
rtl/ldpc/kpd_ldpc_rx_buffer.v
rtl/ldpc/kpd_ldpc_rx_load.v
rtl/ldpc/kpd_ldpc_rx_merge.v
rtl/ldpc/kpd_ldpc_rx_pass.v
rtl/ldpc/kpd_ldpc_rx_split.v
rtl/ldpc/kpd_ldpc_rx_stream.v
rtl/ldpc/kpd_ldpc_rx.v
rtl/ldpc/kpd_ldpc_harq_jobs.v
rtl/ldpc/kpd_ldpc_harq_read.v
rtl/ldpc/kpd_ldpc_harq_write.v
rtl/ldpc/kpd_ldpc_harq.v
rtl/ldpc/kpd_ldpc_core_rom.v
rtl/ldpc/kpd_ldpc_core_shift.v
rtl/ldpc/kpd_ldpc_core_cnu.v
rtl/ldpc/kpd_ldpc_core_hd.v
rtl/ldpc/kpd_ldpc_core_load.v
rtl/ldpc/kpd_ldpc_core.v
rtl/ldpc/kpd_ldpc_out_crc.v
rtl/ldpc/kpd_ldpc_out_gear.v
rtl/ldpc/kpd_ldpc_out_issue.v
rtl/ldpc/kpd_ldpc_out_pack.v
rtl/ldpc/kpd_ldpc_out_status.v
rtl/ldpc/kpd_ldpc_out.v
rtl/ldpc/kpd_ldpc_top.v
