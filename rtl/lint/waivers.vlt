`verilator_config

// Waiver reasons are given beside each line.
