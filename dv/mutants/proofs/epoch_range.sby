[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -formal kl_regs.v
read_verilog -sv -formal epoch_range.sv
prep -top epoch_range
async2sync

[files]
epoch_range.sv
../../../rtl/top/kl_regs.v
../../../rtl/include/kl_params.vh
../../../rtl/include/kl_msg.vh
../../../rtl/include/kl_slice_defs.vh
../../../rtl/include/kl_regmap.vh
../../../rtl/include/kl_tag_defs.vh
../../../rtl/include/kl_err_defs.vh
../../../rtl/include/kl_lib_secded.vh
