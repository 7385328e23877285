`verilator_config

// The system testbench of the queue manager measures sqs_vqm and the common
// pieces only. The units of Squaresail-ERU are measured by their own tests,
// and leaving their points and those of the testbench out of these builds
// takes a seventh off the C++ that the compiler has to build.
coverage_off -file "*/dv/*"
coverage_off -file "*/formal/*"
coverage_off -file "*/rtl/model/*"
coverage_off -file "*/rtl/sqs_eru.sv"
coverage_off -file "*/rtl/sqs_csr.sv"
coverage_off -file "*/rtl/sqs_qctx.sv"
coverage_off -file "*/rtl/sqs_rst.sv"
coverage_off -file "*/rtl/sqs_tag*.sv"
coverage_off -file "*/rtl/sqs_tdn*.sv"
coverage_off -file "*/rtl/sqs_dmq*.sv"
coverage_off -file "*/rtl/sqs_evt*.sv"
