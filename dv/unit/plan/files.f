rtl/common/kpd_ram_sp.v
rtl/common/kpd_fifo.v
rtl/plan/kpd_plan_div.v
rtl/plan/kpd_plan_cam.v
rtl/plan/kpd_plan_coreset.v
rtl/plan/kpd_plan_qcl.v
rtl/plan/kpd_plan_window.v
rtl/plan/kpd_plan_snapshot.v
rtl/plan/kpd_plan_load.v
rtl/plan/kpd_plan_pass1.v
rtl/plan/kpd_plan_modmul.v
rtl/plan/kpd_plan_hash.v
rtl/plan/kpd_plan_visit.v
rtl/plan/kpd_plan_limits.v
rtl/plan/kpd_plan_list.v
rtl/plan/kpd_plan_pass2.v
rtl/plan/kpd_plan.v
dv/sva/kpd_plan_checker.sv
