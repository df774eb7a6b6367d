[tasks]
bmc_same
bmc_apart

[options]
bmc_same: mode bmc
bmc_apart: mode bmc
bmc_same: depth 24
bmc_apart: depth 24

[engines]
bmc_same: abc bmc3
bmc_apart: abc bmc3

[script]
bmc_same: read_slang -D SYNTHESIS +incdir+. -f files.f --top fy_formal_sched -G TABLE_W=4 -G BANK_A=0 -G BANK_B=1
bmc_apart: read_slang -D SYNTHESIS +incdir+. -f files.f --top fy_formal_sched -G TABLE_W=4 -G BANK_A=0 -G BANK_B=4
prep -top fy_formal_sched

[file files.f]
fy_pkg.sv
fy_sched_pkg.sv
fy_sched_bank.sv
fy_sched_timing.sv
fy_sched_older.sv
fy_sched_stage1.sv
fy_sched_dir.sv
fy_sched_pick.sv
fy_sched.sv
fy_formal_sched.sv

[files]
../../rtl/common/fy_assert.svh
../../rtl/common/fy_pkg.sv
../../rtl/sched/fy_sched_pkg.sv
../../rtl/sched/fy_sched_bank.sv
../../rtl/sched/fy_sched_timing.sv
../../rtl/sched/fy_sched_older.sv
../../rtl/sched/fy_sched_stage1.sv
../../rtl/sched/fy_sched_dir.sv
../../rtl/sched/fy_sched_pick.sv
../../rtl/sched/fy_sched.sv
fy_formal_sched.sv
