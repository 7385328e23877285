package tag_tb_pkg;
  import sqs_pkg::*;

  `include "tag_types.svh"
  `include "tag_model.svh"
  `include "tag_sample.svh"
  `include "tag_agents.svh"
  `include "tag_env.svh"
  `include "tag_tests.svh"

endpackage
