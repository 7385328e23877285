package sqs_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;
  import sqs_tb_pkg::*;

  `include "sqs_test_base.svh"
  `include "sqs_test_smoke.svh"
  `include "sqs_test_traffic.svh"
  `include "sqs_test_reset.svh"
  `include "sqs_test_rst.svh"
  `include "sqs_test_queue.svh"
  `include "sqs_test_mixed.svh"

  function automatic sqs_test create_test(string name);
    sqs_test_traffic traffic;
    case (name)
      "smoke": begin
        sqs_test_smoke test = new(name);
        return test;
      end
      "traffic": begin
        traffic = new(name);
        return traffic;
      end
      "traffic_long": begin
        traffic = new(name);
        traffic.cycles = 150000;
        traffic.max_cycles = 600000;
        return traffic;
      end
      "reset_cc_en": begin
        sqs_test_ctrl_reset test = new(name, "cc_en");
        return test;
      end
      "reset_nssr": begin
        sqs_test_ctrl_reset test = new(name, "nssr");
        return test;
      end
      "reset_flr": begin
        sqs_test_ctrl_reset test = new(name, "flr");
        return test;
      end
      "shutdown_normal": begin
        sqs_test_shutdown test = new(name, 1'b0);
        return test;
      end
      "shutdown_abrupt": begin
        sqs_test_shutdown test = new(name, 1'b1);
        return test;
      end
      "qsc_timeout": begin
        sqs_test_qsc_timeout test = new(name);
        return test;
      end
      "rst_n": begin
        sqs_test_rst test = new(name);
        return test;
      end
      "queue": begin
        sqs_test_queue test = new(name);
        return test;
      end
      "mixed": begin
        sqs_test_mixed test = new(name);
        return test;
      end
      "errors": begin
        sqs_test_errors test = new(name);
        return test;
      end
      "fatal": begin
        sqs_test_fatal test = new(name);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
