  // register accesses, checked when the access ends
  function void apb(bit write, bit [11:0] addr, bit [31:0] wdata, bit [31:0] rdata, bit slverr);
    bit [11:0] word = {addr[11:2], 2'b00};
    checks++;
    if (word >= VREG_FN_BASE) begin
      int f = (word - VREG_FN_BASE) / 32;
      bit [11:0] offset = (word - VREG_FN_BASE) % 32;
      if (f > NUM_VF || offset > FN_INFLIGHT) begin
        expect_unmapped(write, word, rdata, slverr);
      end else if (write) begin
        table_write(f, offset, wdata, slverr);
      end else begin
        table_read(f, offset, rdata, slverr);
      end
      return;
    end
    if (write) begin
      global_write(word, wdata, slverr);
    end else begin
      global_read(word, rdata, slverr);
    end
  endfunction

  function void expect_unmapped(bit write, bit [11:0] word, bit [31:0] rdata, bit slverr);
    if (!slverr || (!write && rdata != 0)) begin
      error($sformatf("%s of unmapped 0x%03h: data 0x%0h PSLVERR %b, expected 0 and PSLVERR", write ? "write" : "read",
                      word, rdata, slverr));
    end
  endfunction

  function void expect_err(bit want, bit slverr, string what);
    if (slverr !== want) begin
      error($sformatf("%s: PSLVERR %b, expected %b", what, slverr, want));
    end
  endfunction

  function void expect_read(string name, bit [31:0] seen, bit [31:0] want, bit slverr);
    if (slverr || seen !== want) begin
      error($sformatf("%s read 0x%08h%s, expected 0x%08h", name, seen, slverr ? " with PSLVERR" : "", want));
    end
  endfunction

  function bit overlaps(int f, int new_base, int new_count);
    for (int g = 0; g < NUM_FN; g++) begin
      if (g != f && count[g] > 0 && new_count > 0 && new_base < base[g] + count[g] && base[g] < new_base + new_count) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function void table_write(int f, bit [11:0] offset, bit [31:0] data, bit slverr);
    bit refuse = 0;
    string what = $sformatf("function %0d table write 0x%02h of 0x%08h", f, offset, data);
    table_changed = cycle;
    case (offset)
      FN_ONLINE: begin
        expect_err(0, slverr, what);
        if (f > 0) begin
          bit was = online[f];
          online[f] = data[0];
          uncertain_until[f] = cycle + 4;
          if (was && !data[0]) begin
            trigger(f, RC_OFFLINE);
          end
        end
        return;
      end
      FN_RANGE: begin
        int new_base = data[7:0];
        int new_count = data[23:16];
        refuse = !quiet(f);
        if (f > 0 && new_count == 0) begin
          refuse = refuse;
        end else if (new_base + new_count > NUM_PQ || overlaps(f, new_base, new_count)
                     || (f > 0 && new_base == 0) || (f == 0 && new_base != 0)) begin
          refuse = 1;
        end
        expect_err(refuse, slverr, what);
        if (!refuse && !slverr) begin
          base[f] = (new_count == 0) ? 0 : new_base;
          count[f] = new_count;
        end
      end
      FN_MIN: begin
        int total = data;
        for (int g = 0; g < NUM_FN; g++) begin
          if (g != f) begin
            total += min_slots[g];
          end
        end
        refuse = !quiet(f) || total > sqs_pkg::NUM_TAGS || int'(data) > cap[f] || data > sqs_pkg::NUM_TAGS;
        expect_err(refuse, slverr, what);
        if (!refuse && !slverr) begin
          min_slots[f] = data;
        end
      end
      FN_CAP: begin
        refuse = !quiet(f) || int'(data) < min_slots[f] || data > sqs_pkg::NUM_TAGS;
        expect_err(refuse, slverr, what);
        if (!refuse && !slverr) begin
          cap[f] = data;
        end
      end
      FN_WEIGHT: begin
        refuse = data[7:0] == 0;
        expect_err(refuse, slverr, what);
        if (!refuse && !slverr) begin
          weight[f] = data[7:0];
        end
      end
      default: expect_err(1, slverr, what);
    endcase
  endfunction

  function bit [3:0] state_code(int f);
    if (f == 0) begin
      return (ctrl == CST_READY) ? FN_READY : FN_DISABLED;
    end
    return state[f];
  endfunction

  function void table_read(int f, bit [11:0] offset, bit [31:0] data, bit slverr);
    string name = $sformatf("function %0d 0x%02h", f, offset);
    case (offset)
      FN_ONLINE: expect_read(name, data, (f == 0) ? 1 : online[f], slverr);
      FN_RANGE: expect_read(name, data, {8'h00, 8'(count[f]), 8'h00, 8'(base[f])}, slverr);
      FN_MIN: expect_read(name, data, min_slots[f], slverr);
      FN_CAP: expect_read(name, data, cap[f], slverr);
      FN_WEIGHT: expect_read(name, data, weight[f], slverr);
      FN_STATUS: begin
        if (slverr) begin
          error({name, " read with PSLVERR"});
        end
        if (f == 0 ? !recent(ctrl_changed, 4) : (!recent(state_changed[f], SETTLE) && state[f] != FN_RESETTING)) begin
          if (data[3:0] != state_code(f)) begin
            error($sformatf("%s state %0d, expected %0d", name, data[3:0], state_code(f)));
          end
        end
        if (f > 0 && {data[7:6], data[5], data[4]} != {vif.o_vf_csts_shst[f-1], vif.o_vf_csts_cfs[f-1],
                                                       vif.o_vf_csts_rdy[f-1]}) begin
          error($sformatf("%s CSTS bits 0x%0h differ from the CSTS levels", name, data[7:4]));
        end
        if (f == 0 && data[7:4] != 0) begin
          error({name, " reads CSTS bits for the PF"});
        end
      end
      FN_INFLIGHT: begin
        if (slverr) begin
          error({name, " read with PSLVERR"});
        end
        if (!recent(inflight_changed[f], 6) && data != inflight[f]) begin
          error($sformatf("function %0d in-flight count %0d, expected %0d", f, data, inflight[f]));
        end
      end
      default: expect_unmapped(0, VREG_FN_BASE + 12'(32 * f) + offset, data, slverr);
    endcase
  endfunction

  function int counter_index(bit [11:0] word);
    return (word - VREG_DB_DROP) / 4;
  endfunction

  function void global_write(bit [11:0] word, bit [31:0] data, bit slverr);
    case (word)
      VREG_INT_STATUS: begin
        expect_err(0, slverr, "INT_STATUS write");
        if (data[3]) begin
          fatal_int = 0;
          fatal_int_changed = cycle;
        end
      end
      VREG_INT_ENABLE: begin
        expect_err(0, slverr, "INT_ENABLE write");
        int_enable = data[3:0];
      end
      VREG_SHN_TIMEOUT: begin
        expect_err(0, slverr, "SHN_TIMEOUT write");
        shn_timeout = data;
      end
      VREG_CMD_A: cmd_a = data & 32'hff00_3f0f;
      VREG_CMD_B: cmd_b = data & 32'h00ff_00ff;
      VREG_CMD_C: cmd_c = data & 32'h0000_ffff;
      VREG_CMD_PUSH: begin
        if (fifo.size() >= CMD_DEPTH) begin
          expect_err(1, slverr, "CMD_PUSH with the command FIFO full");
        end else if (slverr) begin
          error($sformatf("CMD_PUSH refused with %0d commands queued", fifo.size()));
        end else begin
          vqm_fw_cmd cmd = new();
          cmd.op = cmd_a[3:0];
          cmd.fn = cmd_a[13:8];
          cmd.ticket = cmd_a[31:24];
          cmd.vqid = cmd_b[7:0];
          cmd.cq_vqid = cmd_b[23:16];
          cmd.size = cmd_c[15:0];
          fifo.push_back(cmd);
        end
        return;
      end
      VREG_DONE_POP: begin
        if (last_read != null) begin
          foreach (done_list[i]) begin
            if (done_list[i] == last_read) begin
              done_list.delete(i);
              break;
            end
          end
          last_read = null;
        end else if (done_list.size() > 0 && done_list[0].complete && !recent(done_list[0].done_cycle, 4)) begin
          void'(done_list.pop_front());
        end
      end
      VREG_DBERR_POP: begin
        if (dberr.size() > 0) begin
          void'(dberr.pop_front());
          dberr_changed = cycle;
        end
      end
      VREG_DB_DROP, VREG_DB_ERR, VREG_DB_LOST, VREG_CPL_DROP, VREG_FETCH_DROP, VREG_INS_REFUSE, VREG_CMD_REFUSE,
      VREG_FN_FATAL: begin
        cnt_lo[counter_index(word)] = 0;
        cnt_hi[counter_index(word)] = 0;
      end
      VREG_CMD_STATUS, VREG_DONE, VREG_DBERR_INFO, VREG_DBERR_VALUE: begin
        expect_err(1, slverr, $sformatf("write to read-only 0x%03h", word));
        return;
      end
      default: begin
        expect_unmapped(1, word, 0, slverr);
        return;
      end
    endcase
    if (slverr && word != VREG_INT_STATUS && word != VREG_INT_ENABLE && word != VREG_SHN_TIMEOUT) begin
      error($sformatf("write to 0x%03h answered with PSLVERR", word));
    end
  endfunction

  function void global_read(bit [11:0] word, bit [31:0] data, bit slverr);
    case (word)
      VREG_INT_STATUS: begin
        if (slverr || data[31:4] != 0) begin
          error("INT_STATUS read");
        end
        if (!recent(fatal_int_changed, 3) && data[3] != fatal_int) begin
          error($sformatf("INT_STATUS.FN_FATAL read %0b, expected %0b", data[3], fatal_int));
        end
      end
      VREG_INT_ENABLE: expect_read("INT_ENABLE", data, int_enable, slverr);
      VREG_SHN_TIMEOUT: expect_read("SHN_TIMEOUT", data, shn_timeout, slverr);
      VREG_CMD_A: expect_read("CMD_A", data, cmd_a, slverr);
      VREG_CMD_B: expect_read("CMD_B", data, cmd_b, slverr);
      VREG_CMD_C: expect_read("CMD_C", data, cmd_c, slverr);
      VREG_CMD_PUSH, VREG_DONE_POP, VREG_DBERR_POP: expect_read("write-only register", data, 0, slverr);
      VREG_CMD_STATUS: if (slverr || data[3:0] > CMD_DEPTH || data[11:8] > DONE_DEPTH) error("CMD_STATUS read");
      VREG_DONE: done_read(data, slverr);
      VREG_DBERR_INFO, VREG_DBERR_VALUE: dberr_read(word, data, slverr);
      VREG_DB_DROP, VREG_DB_ERR, VREG_DB_LOST, VREG_CPL_DROP, VREG_FETCH_DROP, VREG_INS_REFUSE, VREG_CMD_REFUSE,
      VREG_FN_FATAL: begin
        int k = counter_index(word);
        count_e name = count_e'(k);
        if (slverr || int'(data) < cnt_lo[k] || int'(data) > cnt_hi[k]) begin
          error($sformatf("counter %s read %0d, expected %0d to %0d", name.name(), data, cnt_lo[k], cnt_hi[k]));
        end
        // a range narrows to what was read
        cnt_lo[k] = data;
        cnt_hi[k] = data;
      end
      default: expect_unmapped(0, word, data, slverr);
    endcase
  endfunction

  function void done_read(bit [31:0] data, bit slverr);
    int index = -1;
    if (slverr) begin
      error("DONE read with PSLVERR");
    end
    if (!data[31]) begin
      foreach (done_list[i]) begin
        if (done_list[i].complete && !recent(done_list[i].done_cycle, 6)) begin
          error($sformatf("DONE reads empty while the entry of ticket %0d is due", done_list[i].ticket));
          break;
        end
      end
      return;
    end
    foreach (done_list[i]) begin
      if (index < 0 && done_list[i].ticket == data[7:0] && done_list[i].complete) begin
        index = i;
      end
    end
    // a command taken near a state change may have been refused after all
    if (index < 0 && data[30:28] == RES_REFUSED) begin
      foreach (expected_fw[i]) begin
        if (index < 0 && expected_fw[i].either && expected_fw[i].ticket == data[7:0]) begin
          expected_fw[i].result = RES_REFUSED;
          expected_fw[i].complete = 1;
          expected_fw[i].done_cycle = cycle;
          count_event(CNT_CMD_REFUSE);
          expected_fw.delete(i);
          foreach (done_list[k]) begin
            if (done_list[k].ticket == data[7:0] && !done_list[k].complete) begin
              index = k;
            end
          end
        end
      end
      if (index >= 0) begin
        done_list[index].complete = 1;
        done_list[index].result = RES_REFUSED;
      end
    end
    // a command that wins the merge while the controller is not running ends FLUSHED
    if (index < 0 && data[30:28] == RES_FLUSHED) begin
      foreach (expected_fw[i]) begin
        if (index < 0 && expected_fw[i].ticket == data[7:0] && ctrl_changed >= expected_fw[i].taken_at) begin
          expected_fw[i].result = RES_FLUSHED;
          expected_fw[i].complete = 1;
          expected_fw[i].done_cycle = cycle;
          expected_fw.delete(i);
          foreach (done_list[k]) begin
            if (done_list[k].ticket == data[7:0] && !done_list[k].complete) begin
              index = k;
            end
          end
        end
      end
      if (index >= 0) begin
        done_list[index].complete = 1;
        done_list[index].result = RES_FLUSHED;
      end
    end
    if (index < 0) begin
      error($sformatf("DONE entry 0x%08h matches no finished command", data));
      return;
    end
    // done entries enter the FIFO in the order their dones return
    for (int i = 0; i < index; i++) begin
      if (done_list[i].complete && done_list[i].done_cycle + 6 < done_list[index].done_cycle) begin
        error($sformatf("DONE entry of ticket %0d ahead of ticket %0d, which ended earlier", data[7:0],
                        done_list[i].ticket));
        break;
      end
    end
    begin
      vqm_fw_cmd cmd = done_list[index];
      bit [31:0] want = {1'b1, 3'(cmd.result), 4'(cmd.op), 2'b00, 6'(cmd.fn), 8'(cmd.vqid), 8'(cmd.ticket)};
      bit [31:0] mask = (cmd.result < 0 || cmd.either) ? 32'h8fff_ffff : 32'hffff_ffff;
      if ((data & mask) != (want & mask)) begin
        error($sformatf("DONE entry 0x%08h, expected 0x%08h", data, want));
      end
      last_read = cmd;
    end
  endfunction

  function void dberr_read(bit [11:0] word, bit [31:0] data, bit slverr);
    bit [31:0] want = 0;
    if (dberr_unsure) begin
      dberr_unsure = !(dberr.size() == 0 && word == VREG_DBERR_INFO && !data[31]);
      if (!dberr_unsure) begin
        dberr_extra = 0;
      end
      return;
    end
    if (recent(dberr_changed, 6)) begin
      return;
    end
    if (dberr.size() > 0) begin
      want = (word == VREG_DBERR_INFO) ? {1'b1, 1'(dberr[0].kind), 6'(dberr[0].fn), 15'h0000, 9'(dberr[0].index)}
                                       : dberr[0].value;
    end
    expect_read((word == VREG_DBERR_INFO) ? "DBERR_INFO" : "DBERR_VALUE", data, want, slverr);
  endfunction
