+incdir+rtl/common
rtl/common/fy_pkg.sv
rtl/regs/fy_regs_pkg.sv
rtl/fsw/fy_fsw_pkg.sv
rtl/port/fy_port_pkg.sv
rtl/sched/fy_sched_pkg.sv
rtl/common/fy_sync.sv
rtl/common/fy_reset_sync.sv
rtl/common/fy_async_fifo.sv
rtl/common/fy_cdc_handshake.sv
rtl/common/fy_ram_1r1w.sv
rtl/qos/fy_qos_bucket.sv
rtl/qos/fy_qos_arb.sv
rtl/qos/fy_qos.sv
rtl/refresh/fy_refresh.sv
rtl/sched/fy_sched_bank.sv
rtl/sched/fy_sched_timing.sv
rtl/sched/fy_sched_older.sv
rtl/sched/fy_sched_stage1.sv
rtl/sched/fy_sched_pick.sv
rtl/sched/fy_sched_dir.sv
rtl/sched/fy_sched.sv
rtl/port/fy_port_fifo.sv
rtl/port/fy_port_burst.sv
rtl/port/fy_port_rd_split.sv
rtl/port/fy_port_wr_split.sv
rtl/port/fy_port_rob.sv
rtl/port/fy_port_stats.sv
rtl/port/fy_port_front.sv
rtl/port/fy_port_reset.sv
rtl/port/fy_port.sv
rtl/mapq/fy_mapq_alloc.sv
rtl/mapq/fy_mapq_age.sv
rtl/mapq/fy_mapq_dep.sv
rtl/mapq/fy_mapq_urgency.sv
rtl/mapq/fy_mapq.sv
rtl/rdret/fy_rdret.sv
rtl/regs/fy_regs_file.sv
rtl/regs/fy_regs_cfg_cdc.sv
rtl/regs/fy_regs_table_cdc.sv
rtl/regs/fy_regs_port_cdc.sv
rtl/regs/fy_regs.sv
rtl/fsw/fy_fsw_hs.sv
rtl/fsw/fy_fsw_pd.sv
rtl/fsw/fy_fsw_budget.sv
rtl/fsw/fy_fsw_inject.sv
rtl/fsw/fy_fsw_req.sv
rtl/fsw/fy_fsw_seq.sv
rtl/fsw/fy_fsw.sv
rtl/core/fy_lpddrc.sv
rtl/top/fy_lpddrc_p4.sv
