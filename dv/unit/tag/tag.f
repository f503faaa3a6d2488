-F ../../../rtl/kl_lib.f
../../../rtl/slice/kl_tag.v
../../../rtl/slice/kl_tag_bank.v
../../checkers/kl_chk_lib_ram_masked.sv
../../checkers/kl_chk_tag.sv
tb_kl_tag.sv
