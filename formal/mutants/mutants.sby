[tasks]
m30
m40
m44

[options]
m30: mode prove
m30: depth 4
m40: mode prove
m44: mode prove
m44: depth 2

[engines]
m30: smtbmc yices
m40: abc pdr
m44: smtbmc yices

[script]
m30: exec -expect-return 0 -- bash apply_mutant.sh mutants.tsv m30 fy_sched_pick.sv fy_sched_pick_m30.sv
m30: read_slang -D SYNTHESIS +incdir+. -f files_m30.f --top fy_formal_m30 -G DEPTH=4
m40: exec -expect-return 0 -- bash apply_mutant.sh mutants.tsv m40 fy_sched_stage1.sv fy_sched_stage1_m40.sv
m40: read_slang -D SYNTHESIS +incdir+. -f files_m40.f --top fy_formal_m40 -G DEPTH=4
m30: prep -top fy_formal_m30
m40: prep -top fy_formal_m40
m44: exec -expect-return 0 -- bash apply_mutant.sh mutants.tsv m44 fy_qos_bucket.sv fy_qos_bucket_m44.sv
m44: read_slang -D SYNTHESIS +incdir+. -f files_m44.f --top fy_formal_m44
m44: prep -top fy_formal_m44

[file files_m30.f]
fy_pkg.sv
fy_sched_pkg.sv
fy_sched_pick.sv
fy_sched_pick_m30.sv
fy_formal_m30.sv

[file files_m40.f]
fy_pkg.sv
fy_sched_pkg.sv
fy_sched_older.sv
fy_sched_stage1.sv
fy_sched_stage1_m40.sv
fy_formal_m40.sv

[file files_m44.f]
fy_qos_bucket.sv
fy_qos_bucket_m44.sv
fy_formal_m44.sv

[files]
../../rtl/common/fy_assert.svh
../../rtl/common/fy_pkg.sv
../../rtl/sched/fy_sched_pkg.sv
../../rtl/sched/fy_sched_older.sv
../../rtl/sched/fy_sched_stage1.sv
../../rtl/sched/fy_sched_pick.sv
../../rtl/qos/fy_qos_bucket.sv
../../dv/mutants/mutants.tsv
apply_mutant.sh
fy_formal_m40.sv
fy_formal_m30.sv
fy_formal_m44.sv
