`verilator_config
// Only rtl/ is measured. Counting the testbench's own lines would put a
// counter into every copy of every task that Verilator inlines, which makes
// the top-level build larger for figures that nobody reads.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/model/*"
