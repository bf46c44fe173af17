`verilator_config

// TESTBENCH AND MODELS
// Only rtl/ is counted, so the testbenches and the models in dv/ are built without line and
// branch points, which cost run time. Their cover properties keep their points.
coverage_off -file "*dv/*"
