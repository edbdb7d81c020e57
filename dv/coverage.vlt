`verilator_config
// Coverage builds count the lines and branches of rtl/ and the cover points. The testbenches
// and checkers get no line or branch points, which would cost run time and count for nothing.
coverage_off -file "dv/*"
