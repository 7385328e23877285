// PF and two VFs enabled, I/O on each, drained and counted
class vqm_test_smoke extends vqm_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    int vfs = (NUM_VF < 2) ? NUM_VF : 2;
    int io = io_queues_for(vfs, 2);
    standard_setup(vfs, io);
    start_traffic();
    env.wait_cycles(4000);
    drain();
    for (int f = 0; f <= vfs; f++) begin
      expect_idle_counts(f);
      if (env.fn_hosts[f].completed == 0) begin
        sqs_tb_log::error($sformatf("function %0d completed no command", f));
      end
    end
  endtask
endclass
