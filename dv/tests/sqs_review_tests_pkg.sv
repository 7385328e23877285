package sqs_review_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;
  import sqs_tb_pkg::*;
  import sqs_tests_pkg::*;

  `include "sqs_test_review.svh"

endpackage
