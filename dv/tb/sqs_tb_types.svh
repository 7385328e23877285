typedef enum int {
  KIND_NONE,
  KIND_READ,
  KIND_WRITE
} cmd_kind_e;

// one fetched command, shared by the fetch engine, the command processor and the ledger
class sqs_cmd;
  int unsigned serial;
  int sqid;
  int cid;
  int epoch;
  bit aer;
  bit accepted;
  int tag;
  int gen;
  cmd_kind_e kind;
  int de;
  int num_desc;
  int bursts[];
  int sent;
  int done;
  bit released;
  int cause;
  bit flushed_seen;
  bit err_seen;
  bit cpl_queued;
  bit cpl_sent;
  bit insert_delayed;
  bit [STATUS_W-1:0] status;
  longint fetch_cycle;
  longint insert_cycle;
  longint cqe_cycle;
  bit [STATUS_W-1:0] cqe_status;
endclass

// one descriptor as a data engine holds it
class sqs_desc;
  int unsigned serial;
  int tag;
  int gen;
  bit [DESC_W-1:0] payload;
  int num_bursts;
  int issued;
  int finished;
  bit cut;
  bit err;
endclass

// one AXI burst, from the address handshake to RLAST or B
class sqs_burst;
  int unsigned id;
  int unsigned len;
  bit write;
  bit zero_strobe;
  int unsigned cookie;
  int unsigned beats;
  bit [1:0] resp;
  bit presented;
  bit addr_done;
  bit data_done;
  sqs_burst partner;
endclass

// errors of the testbench's own checks
class sqs_tb_log;
  static int errors = 0;
  static int limit = 20;
  static longint cycle = 0;

  static function void error(string text);
    errors++;
    $display("ERROR %0d [cycle %0d] %s", errors, cycle, text);
  endfunction

  static function void note(string text);
    $display("[cycle %0d] %s", cycle, text);
  endfunction
endclass

// payload holds the command serial [127:96], descriptor index [95:88], bursts [87:80]
// and address [63:0]
function automatic bit [DESC_W-1:0] make_payload(int unsigned serial, int index, int bursts, longint unsigned addr);
  bit [DESC_W-1:0] payload;
  payload = '0;
  payload[127:96] = serial;
  payload[95:88] = 8'(index);
  payload[87:80] = 8'(bursts);
  payload[63:0] = addr;
  return payload;
endfunction
