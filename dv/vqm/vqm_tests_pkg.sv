package vqm_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;
  import sqs_vqm_pkg::NUM_VF;
  import sqs_vqm_pkg::NUM_FN;
  import sqs_vqm_pkg::NUM_PQ;
  import sqs_vqm_pkg::NUM_COUNT;
  import sqs_vqm_pkg::fn_state_e;
  import sqs_vqm_pkg::count_e;
  import sqs_vqm_pkg::FN_DISABLED;
  import sqs_vqm_pkg::FN_ENABLING;
  import sqs_vqm_pkg::FN_READY;
  import sqs_vqm_pkg::FN_SHN_WAIT;
  import sqs_vqm_pkg::FN_SHN_DONE;
  import sqs_vqm_pkg::FN_RESETTING;
  import sqs_vqm_pkg::FN_FAILED;
  import sqs_vqm_pkg::FN_FLR_DONE;
  import sqs_tb_pkg::sqs_tb_log;
  import sqs_tb_pkg::sqs_rng;
  import vqm_tb_pkg::*;

  `include "vqm_test_base.svh"
  `include "vqm_test_smoke.svh"

  function automatic vqm_test create_vqm_test(string name);
    vqm_test test;
    case (name)
      "smoke": begin
        vqm_test_smoke t = new(name);
        test = t;
      end
      default: test = null;
    endcase
    return test;
  endfunction
endpackage
