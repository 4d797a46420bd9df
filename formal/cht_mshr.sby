[tasks]
lines
targets
hazards
covers

[options]
lines: mode bmc
targets: mode bmc
hazards: mode bmc
covers: mode cover
lines: depth 18
targets: depth 15
hazards: depth 15
covers: depth 18
timeout 3000

[engines]
lines: abc bmc3
targets: abc bmc3
hazards: abc bmc3
covers: smtbmc yices

[script]
read_slang -D CHT_R=2 -D CHT_WAYS=2 -D CHT_MSHRS=4 -D CHT_DOMAINS=2 -D CHT_CAPACITY_KIB=1 cht_pkg.sv cht_ram_1r1w.sv cht_tag_arb.sv cht_tag_decide.sv cht_order_tickets.sv cht_mshr_pick.sv cht_mshr_entry.sv cht_mshr_offer.sv cht_mshr.sv cht_mshr_sva.sv cht_mshr_formal.sv --top cht_mshr_formal
prep -top cht_mshr_formal
lines: chformal -assert -remove c:* c:*a_unique_line %d
targets: chformal -assert -remove c:*a_unique_line c:*after_writeback %u
hazards: chformal -assert -remove c:* c:*after_writeback %d
covers: chformal -assert -remove

[files]
../rtl/cht_pkg.sv
../rtl/cht_ram_1r1w.sv
../rtl/cht_tag_arb.sv
../rtl/cht_tag_decide.sv
../rtl/cht_order_tickets.sv
../rtl/cht_mshr_pick.sv
../rtl/cht_mshr_entry.sv
../rtl/cht_mshr_offer.sv
../rtl/cht_mshr.sv
../dv/sva/cht_mshr_sva.sv
cht_mshr_formal.sv
