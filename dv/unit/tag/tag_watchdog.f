-F tag.f
tb_kl_tag_watchdog.sv
