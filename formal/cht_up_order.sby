[tasks]
checks
covers

[options]
checks: mode bmc
covers: mode cover
checks: depth 12
covers: depth 12
timeout 480

[engines]
checks: abc bmc3
covers: smtbmc yices

[script]
read_slang -D CHT_MSHRS=4 -D CHT_DOMAINS=2 cht_pkg.sv cht_up_order.sv cht_up_order_sva.sv cht_up_order_formal.sv --top cht_up_order_formal
prep -top cht_up_order_formal

[files]
../rtl/cht_pkg.sv
../rtl/cht_up_order.sv
../dv/sva/cht_up_order_sva.sv
cht_up_order_formal.sv
