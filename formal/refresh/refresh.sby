[tasks]
free
served
age

[options]
free: mode prove
served: mode prove
age: mode bmc
age: depth 64

[engines]
free: abc pdr
served: abc pdr
age: abc bmc3

[script]
free: read_slang -D SYNTHESIS +incdir+. -f files.f --top fy_formal_refresh -G SERVE_BOUND=0
served: read_slang -D SYNTHESIS +incdir+. -f files.f --top fy_formal_refresh -G SERVE_BOUND=2
age: read_slang -D SYNTHESIS +incdir+. -f files.f --top fy_formal_refresh -G SERVE_BOUND=2 -G AGE_CHECK=1
prep -top fy_formal_refresh

[file files.f]
fy_pkg.sv
fy_refresh.sv
fy_formal_refresh.sv

[files]
../../rtl/common/fy_assert.svh
../../rtl/common/fy_pkg.sv
../../rtl/refresh/fy_refresh.sv
fy_formal_refresh.sv
