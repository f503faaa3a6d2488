-F ../../../rtl/kl_lib.f
../../../rtl/top/kl_regs.v
../../../rtl/top/kl_mnt.v
../../checkers/kl_chk_mnt.sv
../regs/tb_regs_apb_if.sv
tb_kl_mnt.sv
