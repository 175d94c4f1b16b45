# register port protocol checker (bound by each block's bind file)
rtl/regport/check/reg_port_checker.sv
