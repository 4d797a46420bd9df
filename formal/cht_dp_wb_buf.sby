[options]
mode bmc
depth 13
timeout 480

[engines]
abc bmc3

[script]
read_slang cht_pkg.sv cht_fifo.sv cht_ram_1r1w.sv cht_dp_wb_buf.sv cht_dp_wb_buf_sva.sv cht_dp_wb_buf_formal.sv --top cht_dp_wb_buf_formal
prep -top cht_dp_wb_buf_formal

[files]
../rtl/cht_pkg.sv
../rtl/cht_fifo.sv
../rtl/cht_ram_1r1w.sv
../rtl/cht_dp_wb_buf.sv
../dv/sva/cht_dp_wb_buf_sva.sv
cht_dp_wb_buf_formal.sv
