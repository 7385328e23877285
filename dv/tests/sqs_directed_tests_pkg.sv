package sqs_directed_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;
  import sqs_tb_pkg::*;
  import sqs_tests_pkg::*;

  `include "sqs_test_probe.svh"
  `include "sqs_test_teardown.svh"
  `include "sqs_test_targets.svh"
  `include "sqs_test_events.svh"
  `include "sqs_test_registers.svh"
  `include "sqs_test_recovery.svh"
  `include "sqs_test_coverage.svh"
  `include "sqs_test_erst.svh"
  `include "sqs_test_review2.svh"
  `include "sqs_test_settle.svh"
  `include "sqs_test_vqm.svh"
  `include "sqs_test_waits.svh"
  `include "sqs_test_actions.svh"
  `include "sqs_test_status.svh"
  `include "sqs_test_walk_load.svh"

  function automatic sqs_test create_directed_test(string name);
    sqs_test test = create_teardown_test(name);
    if (test == null) begin
      test = create_targets_test(name);
    end
    if (test == null) begin
      test = create_events_test(name);
    end
    if (test == null) begin
      test = create_registers_test(name);
    end
    if (test == null) begin
      test = create_recovery_test(name);
    end
    if (test == null) begin
      test = create_erst_test(name);
    end
    if (test == null) begin
      test = create_review2_test(name);
    end
    if (test == null) begin
      test = create_coverage_test(name);
    end
    if (test == null) begin
      test = create_settle_test(name);
    end
    if (test == null) begin
      test = create_vqm_test(name);
    end
    if (test == null) begin
      test = create_waits_test(name);
    end
    if (test == null) begin
      test = create_actions_test(name);
    end
    if (test == null) begin
      test = create_status_test(name);
    end
    if (test == null) begin
      test = create_walk_load_test(name);
    end
    return test;
  endfunction

endpackage
