# register port: package and interface, repository-relative; one file a line
rtl/regport/reg_port_pkg.sv
rtl/regport/reg_port_if.sv
