`verilator_config

// only rtl/ is measured, so the testbenches and the reference model count no lines or branches,
// while the cover modules keep their cover points
coverage_off -file "*dv/*"

// the bound checkers are testbench code whose failure actions run only when an assertion fails,
// and their cover points still count
coverage_off -file "*rtl/checkers/*"
coverage_off -file "*rtl/home/checkers/*"
coverage_off -file "*rtl/d2d/checkers/*"
