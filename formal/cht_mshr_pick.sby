[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D CHT_MSHRS=4 cht_pkg.sv cht_mshr_pick.sv cht_mshr_pick_sva.sv cht_mshr_pick_formal.sv --top cht_mshr_pick_formal
prep -top cht_mshr_pick_formal

[files]
../rtl/cht_pkg.sv
../rtl/cht_mshr_pick.sv
../dv/sva/cht_mshr_pick_sva.sv
cht_mshr_pick_formal.sv
