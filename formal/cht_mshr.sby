[tasks]
lines deep line_check
targets deep target_check
hazards deep hazard_check
covers deep cover_check
wide_lines wide line_check
wide_targets wide target_check
wide_hazards wide hazard_check
wide_covers wide cover_check

[options]
line_check: mode bmc
target_check: mode bmc
hazard_check: mode bmc
cover_check: mode cover
# two entries reach an entry's reuse at cycle 17 for a fraction of the cost of four
deep: depth 18
wide: depth 13
timeout 3000

[engines]
# Glucose (-g) decides the hazard runs and the two-entry target run faster than the default solver of bmc3.
line_check: abc bmc3
targets: abc bmc3 -g
wide_targets: abc bmc3
hazard_check: abc bmc3 -g
cover_check: smtbmc yices

[script]
deep: read_slang -D CHT_R=2 -D CHT_WAYS=2 -D CHT_MSHRS=2 -D CHT_DOMAINS=2 -D CHT_CAPACITY_KIB=1 cht_pkg.sv cht_ram_1r1w.sv cht_tag_arb.sv cht_tag_decide.sv cht_order_tickets.sv cht_mshr_pick.sv cht_mshr_entry.sv cht_mshr_offer.sv cht_mshr_serve.sv cht_mshr.sv cht_mshr_sva.sv cht_mshr_formal.sv --top cht_mshr_formal
wide: read_slang -D CHT_R=2 -D CHT_WAYS=2 -D CHT_MSHRS=4 -D CHT_DOMAINS=2 -D CHT_CAPACITY_KIB=1 cht_pkg.sv cht_ram_1r1w.sv cht_tag_arb.sv cht_tag_decide.sv cht_order_tickets.sv cht_mshr_pick.sv cht_mshr_entry.sv cht_mshr_offer.sv cht_mshr_serve.sv cht_mshr.sv cht_mshr_sva.sv cht_mshr_formal.sv --top cht_mshr_formal
prep -top cht_mshr_formal
line_check: chformal -assert -remove c:* c:*a_unique_line %d
target_check: chformal -assert -remove c:*a_unique_line c:*after_writeback %u
hazard_check: chformal -assert -remove c:* c:*after_writeback %d
cover_check: chformal -assert -remove
# a chain of two waiting requests needs a third entry
covers: chformal -cover -remove c:*c_wait_on_wait
# covers beyond depth 13
wide_covers: chformal -cover -remove c:*c_fill c:*c_fill_retry c:*c_reuse_same_line c:*c_reuse_other_line

[files]
../rtl/cht_pkg.sv
../rtl/cht_ram_1r1w.sv
../rtl/cht_tag_arb.sv
../rtl/cht_tag_decide.sv
../rtl/cht_order_tickets.sv
../rtl/cht_mshr_pick.sv
../rtl/cht_mshr_entry.sv
../rtl/cht_mshr_offer.sv
../rtl/cht_mshr_serve.sv
../rtl/cht_mshr.sv
../dv/sva/cht_mshr_sva.sv
cht_mshr_formal.sv
