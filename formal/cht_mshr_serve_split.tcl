# run with yosys -c from a folder that holds rtl/ and the unsplit file as gold/cht_mshr.sv
yosys -import

# a build with 8 entries keeps the run short, the split does not depend on the count
set defines {-D CHT_MSHRS=8 -D CHT_DOMAINS=2}
set common {rtl/cht_pkg.sv rtl/cht_ram_1r1w.sv rtl/cht_mshr_pick.sv rtl/cht_order_tickets.sv
  rtl/cht_mshr_entry.sv rtl/cht_mshr_offer.sv}

# gold
read_slang -I rtl {*}$defines {*}$common gold/cht_mshr.sv --top cht_mshr
prep -flatten -top cht_mshr
chformal -remove
memory_map
opt_clean
yosys rename cht_mshr gold
design -stash gold

# gate
read_slang -I rtl {*}$defines {*}$common rtl/cht_mshr_serve.sv rtl/cht_mshr.sv --top cht_mshr
prep -flatten -top cht_mshr
chformal -remove
memory_map
opt_clean
yosys rename cht_mshr gate

# the moved logic keeps its names below the new instance
tee -q -o names.txt select -list gate/w:u_serve.*
set file [open names.txt]
set names [split [string trim [read $file]] "\n"]
close $file
set taken [dict create]
tee -q -o top.txt select -list gate/w:*
set file [open top.txt]
foreach name [split [string trim [read $file]] "\n"] {
  dict set taken $name 1
}
close $file
set moved 0
yosys cd gate
foreach name $names {
  set wire [string range $name 5 end]
  set short [string range $wire 8 end]
  if {![dict exists $taken "gate/$short"]} {
    yosys rename $wire $short
    incr moved
  }
}
yosys cd
puts "renamed $moved wires out of u_serve"

# every output and every net matched by name, flops and RAM words included
design -copy-from gold -as gold gold
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 1
equiv_status -assert
