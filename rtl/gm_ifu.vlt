`verilator_config

