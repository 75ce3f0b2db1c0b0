// Upsets of the fault log's SECDED codewords in the collector and in the stored entries, with
// the log read back over the APB against the recovery model

`define LOGUP_COLLECT dut.u_periph.u_safety_unit.u_collect
`define LOGUP_LOG dut.u_periph.u_safety_unit.u_log

  typedef enum int {
    LOGUP_NONE,
    LOGUP_HELD_DETAIL,
    LOGUP_HELD_CLASS,
    LOGUP_WRITE_DETAIL,
    LOGUP_WRITE_CLASS,
    LOGUP_WRITE_SOURCE,
    LOGUP_STORED_SOURCE,
    LOGUP_STORED_DETAIL,
    LOGUP_STORED_CLASS
  } logup_target_e;

  // Bits are codeword bits as the packed word types lay them out, check bits on top. A second
  // bit below zero makes a single flip. The write-stage source takes its copy from copy.
  typedef struct {
    logup_target_e target;
    int            first_bit;
    int            second_bit;
    int unsigned   copy;
    string         field;
  } logup_flip_t;

  logup_flip_t logup_plan[$];

  // Codeword fields: detail word {check 39:33, detail 32:1, parity 0}, class word
  // {check 41:35, class 34:32, stamp 31:0}, source word {check 26:21, source 20:16, seq 15:0}
  function automatic void logup_plan_make();
    logup_plan = '{
        '{LOGUP_NONE, -1, -1, 0, "reference"},
        '{LOGUP_HELD_DETAIL, 35, -1, 0, "check"},
        '{LOGUP_HELD_DETAIL, 14, -1, 0, "detail"},
        '{LOGUP_HELD_DETAIL, 0, -1, 0, "parity"},
        '{LOGUP_HELD_CLASS, 38, -1, 0, "check"},
        '{LOGUP_HELD_CLASS, 33, -1, 0, "class"},
        '{LOGUP_HELD_CLASS, 5, -1, 0, "stamp"},
        '{LOGUP_WRITE_DETAIL, 39, -1, 0, "check"},
        '{LOGUP_WRITE_DETAIL, 32, -1, 0, "detail"},
        '{LOGUP_WRITE_DETAIL, 0, -1, 0, "parity"},
        '{LOGUP_WRITE_CLASS, 35, -1, 0, "check"},
        '{LOGUP_WRITE_CLASS, 34, -1, 0, "class"},
        '{LOGUP_WRITE_CLASS, 31, -1, 0, "stamp"},
        '{LOGUP_WRITE_SOURCE, 0, -1, 0, "copy a"},
        '{LOGUP_WRITE_SOURCE, 3, -1, 1, "copy b"},
        '{LOGUP_WRITE_SOURCE, 4, -1, 2, "copy c"},
        '{LOGUP_STORED_SOURCE, 18, -1, 0, "source"},
        '{LOGUP_STORED_SOURCE, 0, -1, 0, "sequence"},
        '{LOGUP_STORED_SOURCE, 24, -1, 0, "check"},
        '{LOGUP_STORED_DETAIL, 20, -1, 0, "detail"},
        '{LOGUP_STORED_DETAIL, 0, -1, 0, "parity"},
        '{LOGUP_STORED_DETAIL, 36, -1, 0, "check"},
        '{LOGUP_STORED_CLASS, 32, -1, 0, "class"},
        '{LOGUP_STORED_CLASS, 11, -1, 0, "stamp"},
        '{LOGUP_STORED_CLASS, 41, -1, 0, "check"},
        '{LOGUP_STORED_SOURCE, 3, 19, 0, "sequence and source"},
        '{LOGUP_STORED_DETAIL, 7, 37, 0, "detail and check"},
        '{LOGUP_STORED_CLASS, 2, 40, 0, "stamp and check"},
        '{LOGUP_NONE, -1, -1, 0, "after the doubles"}
    };
  endfunction

  localparam int unsigned LogupWaitCycles = 64;

  longint      logup_arrival[$];
  int unsigned logup_flips;
  logic [FlipWordW-1:0] logup_word;

  function automatic bit logup_owns(string name);
    return name == "log_upset";
  endfunction

  task automatic logup_configure();
    if (!logup_owns(test_name)) return;
    ends_by_testbench = 1'b1;
    log_read_flags = 1'b1;
    log_doubles_planted = 1'b1;
    model.predict_seq = 1'b1;
    logup_plan_make();
    host_write(SafInjEnable, 32'h1);
  endtask

  // The idle program raises no event, so every entry of the log is one of ours
  always @(posedge clk) begin
    if (logup_owns(test_name) && rst_n && por_done && scoreboard.enable) begin
      for (int s = 0; s < NumErrSrc; s++) begin
        if (dut.err_events[s].valid) begin
          fail($sformatf("log_upset: unexpected %s, detail %08h", err_src_e'(s),
                         dut.err_events[s].detail));
        end
      end
    end
  end

  // One codeword flip, at a falling edge
  task automatic logup_flip(logup_target_e target, int unsigned slot, int unsigned bit_index,
                            int unsigned copy = 0);
    logic [63:0] mask = 64'(1) << bit_index;
    case (target)
      LOGUP_HELD_DETAIL:
      `LOGUP_COLLECT.held_detail_word_q[ERR_INJECT] = dor_safety_pkg::log_detail_word_t'(
          `LOGUP_COLLECT.held_detail_word_q[ERR_INJECT] ^ mask[$bits(dor_safety_pkg::log_detail_word_t)-1:0]);
      LOGUP_HELD_CLASS:
      `LOGUP_COLLECT.held_class_word_q[ERR_INJECT] = dor_safety_pkg::log_class_word_t'(
          `LOGUP_COLLECT.held_class_word_q[ERR_INJECT] ^ mask[$bits(dor_safety_pkg::log_class_word_t)-1:0]);
      LOGUP_WRITE_DETAIL:
      `LOGUP_COLLECT.log_detail_word_q = dor_safety_pkg::log_detail_word_t'(
          `LOGUP_COLLECT.log_detail_word_q ^ mask[$bits(dor_safety_pkg::log_detail_word_t)-1:0]);
      LOGUP_WRITE_CLASS:
      `LOGUP_COLLECT.log_class_word_q = dor_safety_pkg::log_class_word_t'(
          `LOGUP_COLLECT.log_class_word_q ^ mask[$bits(dor_safety_pkg::log_class_word_t)-1:0]);
      LOGUP_WRITE_SOURCE: begin
        case (copy)
          0: begin
            logup_word = FlipWordW'(`LOGUP_COLLECT.u_log_src.copy_a_q) ^ (FlipWordW'(1) << bit_index);
            force `LOGUP_COLLECT.u_log_src.copy_a_q = logup_word;
            #1ps;
            release `LOGUP_COLLECT.u_log_src.copy_a_q;
          end
          1: begin
            logup_word = FlipWordW'(`LOGUP_COLLECT.u_log_src.copy_b_q) ^ (FlipWordW'(1) << bit_index);
            force `LOGUP_COLLECT.u_log_src.copy_b_q = logup_word;
            #1ps;
            release `LOGUP_COLLECT.u_log_src.copy_b_q;
          end
          default: begin
            logup_word = FlipWordW'(`LOGUP_COLLECT.u_log_src.copy_c_q) ^ (FlipWordW'(1) << bit_index);
            force `LOGUP_COLLECT.u_log_src.copy_c_q = logup_word;
            #1ps;
            release `LOGUP_COLLECT.u_log_src.copy_c_q;
          end
        endcase
      end
      LOGUP_STORED_SOURCE:
      `LOGUP_LOG.u_source_ram.mem_q[slot] =
          `LOGUP_LOG.u_source_ram.mem_q[slot] ^ mask[$bits(dor_safety_pkg::log_source_word_t)-1:0];
      LOGUP_STORED_DETAIL:
      `LOGUP_LOG.u_detail_ram.mem_q[slot] =
          `LOGUP_LOG.u_detail_ram.mem_q[slot] ^ mask[$bits(dor_safety_pkg::log_detail_word_t)-1:0];
      LOGUP_STORED_CLASS:
      `LOGUP_LOG.u_class_ram.mem_q[slot] =
          `LOGUP_LOG.u_class_ram.mem_q[slot] ^ mask[$bits(dor_safety_pkg::log_class_word_t)-1:0];
      default: fail($sformatf("log_upset: no flip for target %0d", target));
    endcase
    logup_flips++;
  endtask

  function automatic string logup_place(logup_target_e target);
    case (target)
      LOGUP_HELD_DETAIL: return "holding detail word";
      LOGUP_HELD_CLASS: return "holding class word";
      LOGUP_WRITE_DETAIL: return "write-stage detail word";
      LOGUP_WRITE_CLASS: return "write-stage class word";
      LOGUP_WRITE_SOURCE: return "write-stage source";
      LOGUP_STORED_SOURCE: return "stored source word";
      LOGUP_STORED_DETAIL: return "stored detail word";
      LOGUP_STORED_CLASS: return "stored class word";
      default: return "nothing";
    endcase
  endfunction

  // One ERR_INJECT event from the host. A collector flip goes in while the event is in that
  // stage, and a stored flip once LOG_FILL shows the entry written.
  task automatic logup_event(int unsigned number, logup_flip_t flip);
    logic [31:0] detail = 32'hA5C3_0F1E ^ (32'h0111_1011 * number);
    int unsigned index = model.expected.size();
    logic [31:0] fill;
    fork
      host_write(SafInjEvent, detail);
      begin
        int unsigned waited = 0;
        do begin
          @(negedge clk);
          waited++;
        end while (!`LOGUP_COLLECT.held_q[ERR_INJECT] && waited < LogupWaitCycles);
        if (!`LOGUP_COLLECT.held_q[ERR_INJECT]) begin
          fail($sformatf("log_upset: event %0d never held", number));
        end
        logup_arrival.push_back(longint'(cycle));
        model.raise(ERR_INJECT, detail, '1, cycle);
        if (flip.target inside {LOGUP_HELD_DETAIL, LOGUP_HELD_CLASS}) begin
          logup_flip(flip.target, 0, flip.first_bit);
        end
        if (flip.target inside {LOGUP_WRITE_DETAIL, LOGUP_WRITE_CLASS, LOGUP_WRITE_SOURCE}) begin
          waited = 0;
          do begin
            @(negedge clk);
            waited++;
          end while (!(`LOGUP_COLLECT.log_event_o.valid && `LOGUP_COLLECT.log_event_o.src == ERR_INJECT)
                     && waited < LogupWaitCycles);
          if (!(`LOGUP_COLLECT.log_event_o.valid && `LOGUP_COLLECT.log_event_o.src == ERR_INJECT)) begin
            fail($sformatf("log_upset: event %0d never in the write stage", number));
          end
          logup_flip(flip.target, 0, flip.first_bit, flip.copy);
        end
      end
    join
    repeat (8) @(posedge clk);
    host_read(SafLogFill, fill);
    if (fill[6:0] != index + 1) begin
      fail($sformatf("log_upset: LOG_FILL reads %0d after event %0d", fill[6:0], number));
    end
    if (flip.target inside {LOGUP_STORED_SOURCE, LOGUP_STORED_DETAIL, LOGUP_STORED_CLASS}) begin
      @(negedge clk);
      logup_flip(flip.target, index % FaultLogDepth, flip.first_bit);
      if (flip.second_bit >= 0) begin
        logup_flip(flip.target, index % FaultLogDepth, flip.second_bit);
        model.expect_double_error(index, flip.target == LOGUP_STORED_SOURCE ? 0 :
                                  flip.target == LOGUP_STORED_DETAIL ? 1 : 2);
      end
    end
    $display("log_upset: event %0d (entry %0d) at cycle %0d, %s %s, bits %0d %0d", number, index,
             logup_arrival[$], logup_place(flip.target), flip.field, flip.first_bit,
             flip.second_bit);
  endtask

  task automatic logup_run(output bit handled);
    handled = logup_owns(test_name);
    if (!handled) return;
    repeat (100) @(posedge clk);
    foreach (logup_plan[i]) begin
      logup_event(i, logup_plan[i]);
      repeat (20) @(posedge clk);
    end
    run_done = 1'b1;
  endtask

  // The first entry carries no flip and fixes the timer's offset from the testbench cycle, so
  // every other timestamp is predicted from the cycle its event arrived
  task automatic logup_finish();
    log_entry_t entries[$];
    int unsigned lost;
    longint offset;
    if (!logup_owns(test_name)) return;
    read_fault_log(entries, lost);
    if (lost != 0) fail($sformatf("log_upset: LOG_LOST reads %0d", lost));
    if (entries.size() == 0 || logup_arrival.size() != model.expected.size()) begin
      fail("log_upset: no entries to compare");
      return;
    end
    offset = longint'(entries[0].stamp) - logup_arrival[0];
    for (int i = 1; i < logup_arrival.size(); i++) begin
      model.expect_stamp(i, 32'(logup_arrival[i] + offset));
    end
    foreach (entries[i]) begin
      $display("log %2d: %s class %0d seq %0d detail %08h bad %0b time %0d double %03b/%0b", i,
               source_name(entries[i].src), entries[i].cls, entries[i].seq, entries[i].detail,
               entries[i].detail_bad, longint'(entries[i].stamp) - offset,
               entries[i].double_error, entries[i].any_double);
    end
    void'(model.compare_log(entries, lost));
    $display("MEASURE log_upset: %0d events, %0d codeword flips, %0d entries read", logup_plan.size(),
             logup_flips, entries.size());
  endtask

`undef LOGUP_COLLECT
`undef LOGUP_LOG
