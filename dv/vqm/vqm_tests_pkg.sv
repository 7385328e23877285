package vqm_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;
  import sqs_vqm_pkg::NUM_VF;
  import sqs_vqm_pkg::NUM_FN;
  import sqs_vqm_pkg::NUM_PQ;
  import sqs_vqm_pkg::NUM_COUNT;
  import sqs_vqm_pkg::CMD_DEPTH;
  import sqs_vqm_pkg::DONE_DEPTH;
  import sqs_vqm_pkg::DBERR_DEPTH;
  import sqs_vqm_pkg::fn_state_e;
  import sqs_vqm_pkg::count_e;
  import sqs_vqm_pkg::CNT_FN_FATAL;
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
  import sqs_tb_pkg::sqs_req;
  import vqm_tb_pkg::*;

  `include "vqm_test_base.svh"
  `include "vqm_test_smoke.svh"
  `include "vqm_test_regs.svh"
  `include "vqm_test_fn.svh"
  `include "vqm_test_meet.svh"
  `include "vqm_test_review.svh"
  `include "vqm_test_cov.svh"
  `include "vqm_test_clear.svh"
  `include "vqm_test_sched.svh"
  `include "vqm_test_ring.svh"
  `include "vqm_test_admin.svh"
  `include "vqm_test_random.svh"
  `include "vqm_test_targets.svh"

  function automatic vqm_test create_vqm_test(string name);
    vqm_test_smoke smoke;
    vqm_test_db_errors db_errors;
    vqm_test_fw_cmds fw_cmds;
    vqm_test_rst_n rst_n;
    vqm_test_vf_states vf_states;
    vqm_test_fn_fatal_ctrl_reset fn_fatal_ctrl_reset;
    vqm_test_fn_min_write fn_min_write;
    vqm_test_fn_teardown_paced fn_teardown_paced;
    vqm_test_fn_teardown_join fn_teardown_join;
    vqm_test_fatal_cfs fatal_cfs;
    vqm_test_reset_first_writes reset_first_writes;
    vqm_test_sched_paced sched_paced;
    vqm_test_sched_ring_weighted sched_ring_weighted;
    vqm_test_sq_cq_absent sq_cq_absent;
    vqm_test_sched_admin_first sched_admin_first;
    vqm_test_fn_min_pool fn_min_pool;
    vqm_test_meet meet;
    vqm_test_review review;
    vqm_test_cov cov;
    vqm_test_cpl_at_clear cpl_at_clear;
    vqm_test_random random_test;
    vqm_target_doorbell doorbell;
    vqm_target_shares shares;
    vqm_target_flr flr;
    vqm_target_isolation isolation;
    if (name.len() > 5 && name.substr(0, 4) == "meet_") begin
      meet = new(name, name.substr(5, name.len() - 1));
      return meet;
    end
    if (name.len() > 7 && name.substr(0, 6) == "review_" && name != "review_shares") begin
      review = new(name, name.substr(7, name.len() - 1));
      return review;
    end
    if (name.len() > 4 && name.substr(0, 3) == "cov_") begin
      cov = new(name, name.substr(4, name.len() - 1));
      return cov;
    end
    case (name)
      "smoke": begin
        smoke = new(name);
        return smoke;
      end
      "db_errors": begin
        db_errors = new(name);
        return db_errors;
      end
      "fw_cmds": begin
        fw_cmds = new(name);
        return fw_cmds;
      end
      "rst_n": begin
        rst_n = new(name);
        return rst_n;
      end
      "vf_states": begin
        vf_states = new(name);
        return vf_states;
      end
      "fn_fatal_ctrl_reset": begin
        fn_fatal_ctrl_reset = new(name);
        return fn_fatal_ctrl_reset;
      end
      "fn_min_write": begin
        fn_min_write = new(name);
        return fn_min_write;
      end
      "fn_teardown_paced": begin
        fn_teardown_paced = new(name);
        return fn_teardown_paced;
      end
      "fn_teardown_join": begin
        fn_teardown_join = new(name);
        return fn_teardown_join;
      end
      "fatal_cfs": begin
        fatal_cfs = new(name);
        return fatal_cfs;
      end
      "reset_first_writes": begin
        reset_first_writes = new(name);
        return reset_first_writes;
      end
      "sched_paced": begin
        sched_paced = new(name);
        return sched_paced;
      end
      "sched_ring_weighted": begin
        sched_ring_weighted = new(name);
        return sched_ring_weighted;
      end
      "sched_admin_first": begin
        sched_admin_first = new(name);
        return sched_admin_first;
      end
      "sq_cq_absent": begin
        sq_cq_absent = new(name);
        return sq_cq_absent;
      end
      "fn_min_pool": begin
        fn_min_pool = new(name);
        return fn_min_pool;
      end
      "cpl_at_clear": begin
        cpl_at_clear = new(name);
        return cpl_at_clear;
      end
      "random": begin
        random_test = new(name);
        return random_test;
      end
      "target_doorbell": begin
        doorbell = new(name);
        return doorbell;
      end
      "target_shares": begin
        shares = new(name, 100000);
        return shares;
      end
      "review_shares": begin
        shares = new(name, 20000);
        return shares;
      end
      "target_flr": begin
        flr = new(name);
        return flr;
      end
      "target_isolation": begin
        isolation = new(name, 200000);
        return isolation;
      end
      default: return null;
    endcase
  endfunction
endpackage
