`verilator_config

// Every waiver below carries a comment giving its reason.
