[tasks]
prove
covers

[options]
prove: mode prove
covers: mode cover
covers: depth 24
timeout 300

[engines]
prove: abc pdr
covers: smtbmc yices

[script]
prove: read_slang -D CHT_MSHRS=4 -D CHT_DOMAINS=2 cht_pkg.sv cht_tag_arb.sv cht_tag_arb_sva.sv cht_tag_arb_formal.sv --top cht_tag_arb_formal
covers: read_slang -D CHT_MSHRS=4 -D CHT_DOMAINS=2 -D CHT_FORMAL_COVER cht_pkg.sv cht_tag_arb.sv cht_tag_arb_sva.sv cht_tag_arb_formal.sv --top cht_tag_arb_formal
prep -top cht_tag_arb_formal

[files]
../rtl/cht_pkg.sv
../rtl/cht_tag_arb.sv
../dv/sva/cht_tag_arb_sva.sv
cht_tag_arb_formal.sv
