`verilator_config

// Count no coverage in the testbenches and models, because the report reads
// rtl/ alone and every counter slows the build and the run
coverage_off -file "dv/top/*"
coverage_off -file "dv/axi/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/models/*"
