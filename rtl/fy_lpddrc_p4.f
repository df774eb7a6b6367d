+incdir+rtl/common
rtl/common/fy_pkg.sv
rtl/common/fy_sync.sv
rtl/common/fy_reset_sync.sv
rtl/common/fy_async_fifo.sv
rtl/common/fy_cdc_handshake.sv
rtl/common/fy_ram_1r1w.sv
rtl/qos/fy_qos_bucket.sv
rtl/qos/fy_qos_arb.sv
rtl/qos/fy_qos.sv
rtl/refresh/fy_refresh.sv
