[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS +incdir+. -f files.f --top fy_formal_mapq
prep -top fy_formal_mapq

[file files.f]
fy_pkg.sv
fy_ram_1r1w.sv
fy_mapq_alloc.sv
fy_mapq_age.sv
fy_mapq_dep.sv
fy_mapq_urgency.sv
fy_mapq.sv
fy_formal_mapq.sv

[files]
../../rtl/common/fy_assert.svh
../../rtl/common/fy_pkg.sv
../../rtl/common/fy_ram_1r1w.sv
../../rtl/mapq/fy_mapq_alloc.sv
../../rtl/mapq/fy_mapq_age.sv
../../rtl/mapq/fy_mapq_dep.sv
../../rtl/mapq/fy_mapq_urgency.sv
../../rtl/mapq/fy_mapq.sv
fy_formal_mapq.sv
