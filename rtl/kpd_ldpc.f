rtl/ldpc/kpd_ldpc_cfg.v
rtl/ldpc/kpd_ldpc_job.v
rtl/ldpc/kpd_ldpc_rx.v
rtl/ldpc/kpd_ldpc_harq.v
rtl/ldpc/kpd_ldpc_core.v
rtl/ldpc/kpd_ldpc_out.v
rtl/ldpc/kpd_ldpc_top.v
