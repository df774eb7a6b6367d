[tasks]
m40

[options]
m40: mode prove

[engines]
m40: abc pdr

[script]
m40: exec -expect-return 0 -- bash apply_mutant.sh mutants.tsv m40 fy_sched_stage1.sv fy_sched_stage1_m40.sv
m40: read_slang -D SYNTHESIS +incdir+. -f files_m40.f --top fy_formal_m40 -G DEPTH=4
prep -top fy_formal_m40

[file files_m40.f]
fy_pkg.sv
fy_sched_pkg.sv
fy_sched_older.sv
fy_sched_stage1.sv
fy_sched_stage1_m40.sv
fy_formal_m40.sv

[files]
../../rtl/common/fy_assert.svh
../../rtl/common/fy_pkg.sv
../../rtl/sched/fy_sched_pkg.sv
../../rtl/sched/fy_sched_older.sv
../../rtl/sched/fy_sched_stage1.sv
../../dv/mutants/mutants.tsv
apply_mutant.sh
fy_formal_m40.sv
