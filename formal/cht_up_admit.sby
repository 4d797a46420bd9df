[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D CHT_MSHRS=4 -D CHT_DOMAINS=2 cht_pkg.sv cht_up_admit.sv cht_up_admit_sva.sv cht_up_admit_formal.sv --top cht_up_admit_formal
prep -top cht_up_admit_formal

[files]
../rtl/cht_pkg.sv
../rtl/cht_up_admit.sv
../dv/sva/cht_up_admit_sva.sv
cht_up_admit_formal.sv
