yosys -import
set defs {}
foreach d [split [string trim $::env(DEFS)]] {
  if {$d ne ""} { lappend defs -D $d }
}
read_slang {*}$defs -I rtl -f rtl/cht_llc.f --top cht_llc
hierarchy -check -top cht_llc
yosys proc

# no latch may be inferred anywhere
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

flatten
opt_clean

# undriven nets, multiple drivers and combinational loops are errors
check -assert
