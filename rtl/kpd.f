rtl/common/kpd_ram_sp.v
rtl/common/kpd_fifo.v
rtl/cfg/kpd_cfg_apb.v
rtl/cfg/kpd_cfg_copy.v
rtl/cfg/kpd_cfg_status.v
rtl/cfg/kpd_cfg_tick.v
rtl/cfg/kpd_cfg.v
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
rtl/llrbuf/kpd_llrbuf_bank.v
rtl/llrbuf/kpd_llrbuf_gearbox.v
rtl/llrbuf/kpd_llrbuf_window.v
rtl/llrbuf/kpd_llrbuf.v
rtl/sched/kpd_sched_age.v
rtl/sched/kpd_sched.v
rtl/gather/kpd_gold.v
rtl/gather/kpd_gather_map.v
rtl/gather/kpd_gather.v
rtl/rr/kpd_rr_frozen.v
rtl/rr/kpd_rr.v
rtl/scl/kpd_scl_mem.v
rtl/scl/kpd_scl_pe.v
rtl/scl/kpd_scl_ps.v
rtl/scl/kpd_scl_sort.v
rtl/scl/kpd_scl_node.v
rtl/scl/kpd_scl_min.v
rtl/scl/kpd_scl_slot.v
rtl/scl/kpd_scl_path.v
rtl/scl/kpd_scl_llr.v
rtl/scl/kpd_scl_dec.v
rtl/scl/kpd_scl.v
rtl/crc/kpd_crc_path.v
rtl/crc/kpd_crc_out.v
rtl/crc/kpd_crc.v
rtl/top/kpd_top.v
