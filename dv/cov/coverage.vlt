`verilator_config

// The testbench, its interfaces and the checkers carry no points, so that
// toggle points sit on design nets only. Cover properties still count.
coverage_off -file "dv/*"
