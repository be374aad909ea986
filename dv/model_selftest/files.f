dv/model_selftest/tb_model_selftest.sv
