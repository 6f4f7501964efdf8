rtl/plan/kpd_plan.v
rtl/plan/kpd_plan_pass1.v
rtl/plan/kpd_plan_pass2.v
rtl/plan/kpd_plan_div.v
rtl/plan/kpd_plan_cam.v
rtl/common/kpd_ram_sp.v
rtl/common/kpd_fifo.v
dv/sva/kpd_plan_checker.sv
