-F ../../../rtl/kl_lib.f
../../../rtl/top/kl_regs.v
../../../rtl/slice/kl_sregs.v
tb_regs_apb_if.sv
tb_kl_regs.sv
tb_kl_sregs.sv
