rtl/common/kpd_ram_sp.v
rtl/ceq/kpd_ceq_cfg.v
rtl/ceq/kpd_ceq_dmrs.v
rtl/ceq/kpd_ceq_eq.v
rtl/ceq/kpd_ceq_est.v
rtl/ceq/kpd_ceq_est_interp.v
rtl/ceq/kpd_ceq_est_ls.v
rtl/ceq/kpd_ceq_est_queue.v
rtl/ceq/kpd_ceq_est_smooth.v
rtl/ceq/kpd_ceq_in.v
rtl/ceq/kpd_ceq_in_bitmap.v
rtl/ceq/kpd_ceq_in_check.v
rtl/ceq/kpd_ceq_in_entry.v
rtl/ceq/kpd_ceq_in_frame.v
rtl/ceq/kpd_ceq_in_out.v
rtl/ceq/kpd_ceq_noise.v
rtl/ceq/kpd_ceq_noise_cell.v
rtl/ceq/kpd_ceq_noise_div.v
rtl/ceq/kpd_ceq_noise_scale.v
rtl/ceq/kpd_ceq_pack.v
rtl/ceq/kpd_ceq_top.v
