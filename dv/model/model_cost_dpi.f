dv/model/tb_model_cost_dpi.sv
