rtl/common/kpd_ram_sp.v
rtl/ceq/kpd_ceq_cfg.v
rtl/ceq/kpd_ceq_in.v
rtl/ceq/kpd_ceq_dmrs.v
rtl/ceq/kpd_ceq_est.v
rtl/ceq/kpd_ceq_noise.v
rtl/ceq/kpd_ceq_eq.v
rtl/ceq/kpd_ceq_pack.v
rtl/ceq/kpd_ceq_top.v
