rtl/ctx/dkt_ctx_pkg.sv
rtl/ctx/dkt_ctx_pin_rows.sv
rtl/ctx/dkt_ctx_pin.sv
rtl/ctx/dkt_ctx_epochs.sv
rtl/ctx/dkt_ctx_resolve.sv
rtl/ctx/dkt_ctx_sizes.sv
rtl/ctx/dkt_ctx_kill.sv
rtl/ctx/dkt_ctx.sv
