-F data.f
tb_kl_data_events.sv
