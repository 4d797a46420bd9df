[gold]
read_slang cht_pkg.sv cht_dp_pkg.sv gold/cht_dp_cmdq.sv --top cht_dp_cmdq
prep -top cht_dp_cmdq
opt_clean

[gate]
read_slang cht_pkg.sv cht_dp_pkg.sv gate/cht_dp_cmdq.sv --top cht_dp_cmdq
prep -top cht_dp_cmdq
opt_clean

[collect *]
group *

[strategy sat]
use sat
depth 1
