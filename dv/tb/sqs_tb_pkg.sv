package sqs_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;

  `include "sqs_tb_rng.svh"
  `include "sqs_tb_cfg.svh"
  `include "sqs_tb_types.svh"
  `include "sqs_tb_ledger.svh"
  `include "sqs_tb_axi.svh"
  `include "sqs_tb_engine.svh"
  `include "sqs_tb_cp.svh"
  `include "sqs_tb_fetch.svh"
  `include "sqs_tb_cqp.svh"
  `include "sqs_tb_host.svh"
  `include "sqs_tb_check.svh"
  `include "sqs_tb_vqm.svh"
  `include "sqs_tb_order.svh"
  `include "sqs_tb_env.svh"

endpackage
