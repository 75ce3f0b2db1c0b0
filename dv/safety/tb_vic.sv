// Unit testbench of the interrupt controller; the test is chosen with +test=NAME
`timescale 1ns / 1ps

module tb_vic;
  import dor_pkg::*;

  localparam realtime ClkPeriod = 15.625ns;
  localparam int unsigned MaxCycles = 200000;
  localparam logic [15:0] VicBase = 16'h2000;
  localparam logic [15:0] Pending = VicBase + 16'h00;
  localparam logic [15:0] PendSet = VicBase + 16'h04;
  localparam logic [15:0] PendClr = VicBase + 16'h08;
  localparam logic [15:0] Enable = VicBase + 16'h0C;
  localparam logic [15:0] Type = VicBase + 16'h10;
  localparam logic [15:0] Active = VicBase + 16'h14;
  localparam logic [15:0] Raw = VicBase + 16'h18;
  localparam logic [15:0] PrioBase = VicBase + 16'h20;
  localparam logic [NumIrq-1:0] Reserved = 32'h0000_FFC0;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  dor_reg_bfm bfm (.clk_i(clk));

  logic     [NumIrq-1:0] src;
  retire_t               vret;
  logic                  release_event;
  rewind_t               rewind;
  logic                  mask;
  irq_req_t              irq;

  dor_vic dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .reg_req_i(bfm.req),
      .reg_rsp_o(bfm.rsp),
      .src_i    (src),
      .vret_i   (vret),
      .release_i(release_event),
      .rewind_i (rewind),
      .mask_i   (mask),
      .irq_o    (irq)
  );

  int errors;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Reference model of the selection
  logic [NumIrq-1:0]      model_enable;
  logic [NumIrq-1:0]      model_pending;
  logic [NumIrq-1:0][2:0] model_prio;

  function automatic int model_winner();
    int best;
    best = -1;
    for (int i = 0; i < NumIrq; i++) begin
      if (model_enable[i] && model_pending[i]) begin
        if (best < 0 || model_prio[i] > model_prio[best]) best = i;
      end
    end
    return best;
  endfunction

  task automatic check_irq(string where);
    int winner;
    winner = model_winner();
    if (winner < 0 && irq.valid) begin
      fail($sformatf("%s: irq %0d presented, none expected", where, irq.id));
    end else if (winner >= 0 && (!irq.valid || irq.id != winner)) begin
      fail($sformatf("%s: irq valid %0b id %0d, expected %0d", where, irq.valid, irq.id, winner));
    end
  endtask

  task automatic write_prio(int source, logic [2:0] value);
    word_t word;
    model_prio[source] = value;
    word = '0;
    for (int f = 0; f < 8; f++) word[4*f+:3] = model_prio[(source/8)*8+f];
    bfm.write(PrioBase + 16'(4 * (source / 8)), word, REG_SRC_DRAIN);
  endtask

  task automatic retire(insn_class_e cls, int id);
    @(negedge clk);
    vret        = '0;
    vret.valid  = 1'b1;
    vret.cls    = cls;
    vret.irq_id = IrqIdW'(id);
    @(negedge clk);
    vret = '0;
  endtask

  task automatic pulse_release();
    @(negedge clk);
    release_event = 1'b1;
    @(negedge clk);
    release_event = 1'b0;
  endtask

  task automatic pulse_rollback();
    @(negedge clk);
    rewind          = '0;
    rewind.valid    = 1'b1;
    rewind.rollback = 1'b1;
    @(negedge clk);
    rewind = '0;
  endtask

  // Random enables, priorities and software pending bits against the model
  task automatic test_priority();
    for (int step = 0; step < 400; step++) begin
      int choice;
      choice = $urandom_range(0, 4);
      case (choice)
        0: begin
          model_enable = $urandom();
          bfm.write(Enable, model_enable, REG_SRC_DRAIN);
        end
        1: write_prio($urandom_range(0, NumIrq - 1), 3'($urandom()));
        2: begin
          word_t bits;
          bits = $urandom() & $urandom();
          model_pending |= bits & ~Reserved;
          bfm.write(PendSet, bits, REG_SRC_DRAIN);
        end
        3: begin
          word_t bits;
          bits = $urandom();
          model_pending &= ~bits;
          bfm.write(PendClr, bits, REG_SRC_DRAIN);
        end
        default: begin
          int winner;
          winner = model_winner();
          // Each entry is confirmed before the next step, because a PEND_SET of an edge
          // source with an unconfirmed entry waits for the release
          if (winner >= 0) begin
            retire(CLS_IRQ, winner);
            pulse_release();
            model_pending[winner] = 1'b0;
          end
        end
      endcase
      check_irq($sformatf("step %0d", step));
      bfm.expect_read(Pending, model_pending);
    end
  endtask

  task automatic test_edge_level();
    word_t value;
    bfm.write(Type, 32'hFFFF_FFFE);
    bfm.write(Enable, 32'h0000_0003);

    // Level source 0 follows its input until acknowledged and low
    src[0] = 1'b1;
    cycles(2);
    if (!irq.valid || irq.id != 0) fail("level source not presented");
    retire(CLS_IRQ, 0);
    cycles(1);
    if (!irq.valid || irq.id != 0) fail("level source dropped while its input is high");
    src[0] = 1'b0;
    cycles(2);
    if (irq.valid) fail("level source still presented after its input fell");

    // Edge source 1: a one-cycle pulse stays pending until the verified entry
    @(negedge clk);
    src[1] = 1'b1;
    @(negedge clk);
    src[1] = 1'b0;
    cycles(20);
    if (!irq.valid || irq.id != 1) fail("edge source lost before its acknowledge");
    bfm.read(Raw, value);
    if (value != 0) fail("RAW shows a level that is gone");
    retire(CLS_IRQ, 1);
    cycles(1);
    if (irq.valid) fail("edge source still pending after the verified entry");

    // A held-high edge input is pending once, not again after the acknowledge
    src[1] = 1'b1;
    cycles(2);
    retire(CLS_IRQ, 1);
    cycles(3);
    if (irq.valid) fail("held edge input raised a second interrupt");
    src[1] = 1'b0;

    // A new edge in the acknowledge cycle waits for the release that confirms the entry
    cycles(2);
    @(negedge clk);
    src[1]      = 1'b1;
    vret        = '0;
    vret.valid  = 1'b1;
    vret.cls    = CLS_IRQ;
    vret.irq_id = 1;
    @(negedge clk);
    vret   = '0;
    src[1] = 1'b0;
    cycles(2);
    if (irq.valid) fail("edge in the acknowledge cycle presented before the release");
    pulse_release();
    cycles(1);
    if (!irq.valid || irq.id != 1) fail("edge in the acknowledge cycle was lost");
    bfm.write(PendClr, 32'h2);
    cycles(1);
    if (irq.valid) fail("PEND_CLR did not clear the edge source");
  endtask

  task automatic test_ack();
    bfm.write(Enable, 32'h0001_0020);
    write_prio(5, 3'd2);
    write_prio(16, 3'd2);
    bfm.write(PendSet, 32'h0001_0020);
    cycles(1);
    if (!irq.valid || irq.id != 5) fail("lower index did not win the tie");

    // Only the verified bundle of an interrupt entry acknowledges
    retire(CLS_ALU, 5);
    retire(CLS_TRAP, 5);
    retire(CLS_CSR, 5);
    cycles(1);
    if (!irq.valid || irq.id != 5) fail("a bundle that is not an interrupt entry acknowledged");
    retire(CLS_IRQ, 16);
    cycles(1);
    if (!irq.valid || irq.id != 5) fail("acknowledge of source 16 changed the winner");
    bfm.expect_read(Pending, 32'h0000_0020);
    retire(CLS_IRQ, 5);
    cycles(1);
    if (irq.valid) fail("source 5 still presented after its verified entry");
    bfm.expect_read(Active, 32'h0000_0000);
  endtask

  // An entry is final only at a release; a rollback before it makes the source pending again
  task automatic test_rollback();
    bfm.write(Enable, 32'h0000_0006);
    write_prio(2, 3'd1);

    // Entry undone by a rollback
    bfm.write(PendSet, 32'h0000_0002);
    retire(CLS_IRQ, 1);
    cycles(1);
    if (irq.valid) fail("source 1 presented after its verified entry");
    pulse_rollback();
    cycles(1);
    if (!irq.valid || irq.id != 1) fail("undone entry not presented again after the rollback");
    bfm.expect_read(Pending, 32'h0000_0002);

    // Entry made final by a release, then a rollback
    retire(CLS_IRQ, 1);
    pulse_release();
    pulse_rollback();
    cycles(1);
    if (irq.valid) fail("released entry presented again after a rollback");
    bfm.expect_read(Pending, 32'h0000_0000);

    // Release in the entry's own cycle covers it
    bfm.write(PendSet, 32'h0000_0002);
    @(negedge clk);
    vret          = '0;
    vret.valid    = 1'b1;
    vret.cls      = CLS_IRQ;
    vret.irq_id   = 1;
    release_event = 1'b1;
    @(negedge clk);
    vret          = '0;
    release_event = 1'b0;
    pulse_rollback();
    cycles(1);
    if (irq.valid) fail("entry released in its own cycle presented again");

    // Entry verified in the rollback's cycle is undone, and a retry undoes nothing
    bfm.write(PendSet, 32'h0000_0006);
    cycles(1);
    if (!irq.valid || irq.id != 2) fail("higher priority source 2 did not win");
    @(negedge clk);
    vret            = '0;
    vret.valid      = 1'b1;
    vret.cls        = CLS_IRQ;
    vret.irq_id     = 2;
    rewind          = '0;
    rewind.valid    = 1'b1;
    rewind.rollback = 1'b1;
    @(negedge clk);
    vret   = '0;
    rewind = '0;
    cycles(1);
    if (!irq.valid || irq.id != 2) fail("entry verified in the rollback cycle was acknowledged");
    retire(CLS_IRQ, 2);
    @(negedge clk);
    rewind       = '0;
    rewind.valid = 1'b1;
    @(negedge clk);
    rewind = '0;
    cycles(1);
    if (!irq.valid || irq.id != 1) fail("a retry made an acknowledged entry pending again");
    bfm.expect_read(Pending, 32'h0000_0002);
  endtask

  // One-cycle pulse on an edge source
  task automatic rise(int source);
    @(negedge clk);
    src[source] = 1'b1;
    @(negedge clk);
    src[source] = 1'b0;
  endtask

  // Takes every entry of a source that the VIC presents, each confirmed by a release, and
  // returns how many there were
  task automatic take_all(int source, output int taken);
    taken = 0;
    cycles(1);
    while (irq.valid && irq.id == source && taken < 8) begin
      retire(CLS_IRQ, source);
      pulse_release();
      taken++;
      cycles(1);
    end
  endtask

  task automatic expect_entries(int source, int want, string what);
    int taken;
    take_all(source, taken);
    if (taken != want) fail($sformatf("%s: %0d entries of source %0d, expected %0d", what, taken,
                                      source, want));
    bfm.expect_read(Pending, 32'h0);
  endtask

  // A second rise while an entry is unconfirmed gives one more entry, with a rollback between
  // them or without
  task automatic test_second_edge();
    bfm.write(Enable, 32'h0000_0004);

    // Without a rollback
    rise(2);
    retire(CLS_IRQ, 2);
    rise(2);
    cycles(1);
    if (irq.valid) fail("second rise presented before the first entry was confirmed");
    pulse_release();
    expect_entries(2, 1, "second rise, no rollback");

    // Second rise between verification and a rollback
    rise(2);
    retire(CLS_IRQ, 2);
    rise(2);
    pulse_rollback();
    cycles(1);
    if (!irq.valid || irq.id != 2) fail("undone entry not presented again");
    expect_entries(2, 2, "second rise before a rollback");

    // A third rise merges with the second
    rise(2);
    retire(CLS_IRQ, 2);
    rise(2);
    rise(2);
    pulse_rollback();
    expect_entries(2, 2, "three rises before a rollback");

    // Rise in the acknowledge cycle, then a rollback
    rise(2);
    @(negedge clk);
    src[2]      = 1'b1;
    vret        = '0;
    vret.valid  = 1'b1;
    vret.cls    = CLS_IRQ;
    vret.irq_id = 2;
    @(negedge clk);
    vret   = '0;
    src[2] = 1'b0;
    pulse_rollback();
    expect_entries(2, 2, "rise in the acknowledge cycle before a rollback");

    // Rise in the rollback cycle
    rise(2);
    retire(CLS_IRQ, 2);
    @(negedge clk);
    src[2]          = 1'b1;
    rewind          = '0;
    rewind.valid    = 1'b1;
    rewind.rollback = 1'b1;
    @(negedge clk);
    src[2] = 1'b0;
    rewind = '0;
    expect_entries(2, 2, "rise in the rollback cycle");

    // Entry verified in the rollback cycle with a rise in that cycle
    rise(2);
    @(negedge clk);
    src[2]          = 1'b1;
    vret            = '0;
    vret.valid      = 1'b1;
    vret.cls        = CLS_IRQ;
    vret.irq_id     = 2;
    rewind          = '0;
    rewind.valid    = 1'b1;
    rewind.rollback = 1'b1;
    @(negedge clk);
    src[2] = 1'b0;
    vret   = '0;
    rewind = '0;
    expect_entries(2, 2, "rise with an entry verified in the rollback cycle");

    // Rise in the cycle of the release that confirms the entry pends at once
    rise(2);
    retire(CLS_IRQ, 2);
    @(negedge clk);
    src[2]        = 1'b1;
    release_event = 1'b1;
    @(negedge clk);
    src[2]        = 1'b0;
    release_event = 1'b0;
    cycles(1);
    if (!irq.valid || irq.id != 2) fail("rise in the release cycle not pending at once");
    pulse_rollback();
    expect_entries(2, 1, "rise in the release cycle");

    // Two rollbacks before the re-taken entry is confirmed keep the second rise
    rise(2);
    retire(CLS_IRQ, 2);
    rise(2);
    pulse_rollback();
    retire(CLS_IRQ, 2);
    pulse_rollback();
    expect_entries(2, 2, "second rise over two rollbacks");

    // A release before the re-taken entry leaves the second rise waiting
    rise(2);
    retire(CLS_IRQ, 2);
    rise(2);
    pulse_rollback();
    pulse_release();
    expect_entries(2, 2, "release before the re-taken entry");

    // A rise after the rollback, before the re-taken entry, is a second interrupt as well
    rise(2);
    retire(CLS_IRQ, 2);
    pulse_rollback();
    rise(2);
    expect_entries(2, 2, "rise between the rollback and the re-taken entry");

    // A PEND_SET after the acknowledge, then a rollback
    rise(2);
    retire(CLS_IRQ, 2);
    bfm.write(PendSet, 32'h0000_0004);
    pulse_rollback();
    expect_entries(2, 2, "PEND_SET after the acknowledge before a rollback");

    // A change to level drops the second rise
    rise(2);
    retire(CLS_IRQ, 2);
    rise(2);
    bfm.write(Type, 32'hFFFF_FFFB);
    bfm.write(Type, 32'hFFFF_FFFF);
    pulse_rollback();
    expect_entries(2, 1, "type changed before the rollback");

    // PEND_CLR drops the second rise
    rise(2);
    retire(CLS_IRQ, 2);
    rise(2);
    bfm.write(PendClr, 32'h0000_0004);
    pulse_rollback();
    expect_entries(2, 1, "PEND_CLR before the rollback");
  endtask

  // One register write with a rise, an acknowledge, a release or a rollback of the source in the
  // same cycle
  task automatic write_in_cycle(logic [15:0] addr, int source, bit with_rise, bit with_ack,
                                bit with_release, bit with_rollback);
    fork
      bfm.write(addr, word_t'(1) << source);
      begin
        @(negedge clk);
        src[source]   = with_rise;
        vret          = '0;
        vret.valid    = with_ack;
        vret.cls      = CLS_IRQ;
        vret.irq_id   = IrqIdW'(source);
        release_event = with_release;
        rewind        = '0;
        if (with_rollback) begin
          rewind.valid    = 1'b1;
          rewind.rollback = 1'b1;
        end
        @(negedge clk);
        src[source]   = 1'b0;
        vret          = '0;
        release_event = 1'b0;
        rewind        = '0;
      end
    join
  endtask

  task automatic expect_held(string what);
    cycles(1);
    if (irq.valid) fail($sformatf("%s: presented before the first entry was confirmed", what));
  endtask

  // On an edge source a PEND_SET bit is a request like a rise. While an entry of the source is
  // outstanding it is kept in the again bit, and on a source that is already pending it merges.
  task automatic test_pend_set_again();
    bfm.write(Enable, 32'h0000_0004);

    // Nothing outstanding: a PEND_SET with a rise, and a PEND_SET while pending, are one entry
    write_in_cycle(PendSet, 2, 1'b1, 1'b0, 1'b0, 1'b0);
    expect_entries(2, 1, "PEND_SET with a rise");
    rise(2);
    bfm.write(PendSet, 32'h0000_0004);
    expect_entries(2, 1, "PEND_SET while pending");

    // A PEND_SET with a rise after the acknowledge keeps the again bit
    rise(2);
    retire(CLS_IRQ, 2);
    write_in_cycle(PendSet, 2, 1'b1, 1'b0, 1'b0, 1'b0);
    expect_held("PEND_SET with a rise after the acknowledge");
    pulse_rollback();
    expect_entries(2, 2, "PEND_SET with a rise after the acknowledge, then a rollback");
    rise(2);
    retire(CLS_IRQ, 2);
    write_in_cycle(PendSet, 2, 1'b1, 1'b0, 1'b0, 1'b0);
    pulse_release();
    expect_entries(2, 1, "PEND_SET with a rise after the acknowledge, then a release");

    // A PEND_SET while the again bit is set merges with it
    rise(2);
    retire(CLS_IRQ, 2);
    rise(2);
    bfm.write(PendSet, 32'h0000_0004);
    pulse_rollback();
    expect_entries(2, 2, "PEND_SET while the again bit is set");

    // A PEND_SET after the acknowledge waits for the release
    rise(2);
    retire(CLS_IRQ, 2);
    bfm.write(PendSet, 32'h0000_0004);
    expect_held("PEND_SET after the acknowledge");
    pulse_rollback();
    expect_entries(2, 2, "PEND_SET after the acknowledge, then a rollback");

    // PEND_SET in the acknowledge cycle
    rise(2);
    write_in_cycle(PendSet, 2, 1'b0, 1'b1, 1'b0, 1'b0);
    expect_held("PEND_SET in the acknowledge cycle");
    pulse_rollback();
    expect_entries(2, 2, "PEND_SET in the acknowledge cycle");

    // PEND_SET in the rollback cycle
    rise(2);
    retire(CLS_IRQ, 2);
    write_in_cycle(PendSet, 2, 1'b0, 1'b0, 1'b0, 1'b1);
    expect_entries(2, 2, "PEND_SET in the rollback cycle");

    // PEND_SET while the source is pending for the re-taken entry
    rise(2);
    retire(CLS_IRQ, 2);
    pulse_rollback();
    bfm.write(PendSet, 32'h0000_0004);
    expect_entries(2, 2, "PEND_SET before the re-taken entry");

    // PEND_SET in the cycle of the release that confirms the entry pends at once
    rise(2);
    retire(CLS_IRQ, 2);
    write_in_cycle(PendSet, 2, 1'b0, 1'b0, 1'b1, 1'b0);
    cycles(1);
    if (!irq.valid || irq.id != 2) fail("PEND_SET in the release cycle not pending at once");
    expect_entries(2, 1, "PEND_SET in the release cycle");

    // A rise in the cycle of a PEND_CLR is kept, as the set wins
    rise(2);
    retire(CLS_IRQ, 2);
    write_in_cycle(PendClr, 2, 1'b1, 1'b0, 1'b0, 1'b0);
    expect_held("rise in the PEND_CLR cycle");
    pulse_release();
    expect_entries(2, 1, "rise in the PEND_CLR cycle, then a release");
    rise(2);
    retire(CLS_IRQ, 2);
    write_in_cycle(PendClr, 2, 1'b1, 1'b0, 1'b0, 1'b0);
    pulse_rollback();
    expect_entries(2, 2, "rise in the PEND_CLR cycle, then a rollback");

    // A level source takes PEND_SET at once, also in the acknowledge cycle
    bfm.write(Type, 32'hFFFF_FFFB);
    bfm.write(PendSet, 32'h0000_0004);
    write_in_cycle(PendSet, 2, 1'b0, 1'b1, 1'b0, 1'b0);
    cycles(1);
    if (!irq.valid || irq.id != 2) fail("level PEND_SET in the acknowledge cycle was lost");
    expect_entries(2, 1, "level source, PEND_SET in the acknowledge cycle");
  endtask

  // Sources 6 to 15 never become pending, whatever writes, inputs, types or rollbacks they see
  task automatic test_reserved();
    // Writes from the APB
    bfm.write(PendSet, Reserved);
    bfm.write(Enable, Reserved);
    bfm.expect_read(Pending, 32'h0);
    bfm.expect_read(Active, 32'h0);
    bfm.expect_read(Enable, Reserved);
    bfm.write(PendSet, 32'hFFFF_FFFF);
    bfm.expect_read(Pending, ~Reserved);
    bfm.write(PendClr, 32'hFFFF_FFFF);
    bfm.write(Enable, 32'hFFFF_FFFF);

    // Inputs as edges, then as levels
    for (int i = 6; i <= 15; i++) rise(i);
    cycles(2);
    if (irq.valid) fail($sformatf("reserved edge input presented as source %0d", irq.id));
    bfm.expect_read(Pending, 32'h0);
    src = Reserved;
    cycles(2);
    bfm.write(Type, ~Reserved);
    cycles(2);
    if (irq.valid) fail($sformatf("reserved level input presented as source %0d", irq.id));
    bfm.expect_read(Pending, 32'h0);
    bfm.expect_read(Raw, 32'h0);
    bfm.write(Type, 32'hFFFF_FFFF);
    src = '0;
    rise(8);
    bfm.write(Type, ~Reserved);
    bfm.write(PendSet, Reserved);
    bfm.write(Type, 32'hFFFF_FFFF);
    cycles(2);
    if (irq.valid) fail($sformatf("type change presented source %0d", irq.id));

    // An entry bundle of a reserved source, then a release or a rollback
    retire(CLS_IRQ, 6);
    pulse_rollback();
    retire(CLS_IRQ, 15);
    bfm.write(PendSet, Reserved);
    rise(15);
    pulse_release();
    retire(CLS_IRQ, 9);
    rise(9);
    pulse_rollback();
    cycles(2);
    if (irq.valid) fail($sformatf("rollback presented source %0d", irq.id));
    bfm.expect_read(Pending, 32'h0);
    bfm.expect_read(Active, 32'h0);
  endtask

  task automatic test_mask();
    bfm.write(Enable, 32'h8000_0000);
    bfm.write(PendSet, 32'h8000_0000);
    @(negedge clk);
    mask = 1'b1;
    #1ns;
    if (irq.valid) fail("interrupt presented while masked");
    cycles(5);
    if (irq.valid) fail("interrupt presented while masked");
    bfm.expect_read(Active, 32'hC000_001F);
    mask = 1'b0;
    #1ns;
    if (!irq.valid || irq.id != 31) fail("interrupt not presented after the mask fell");
  endtask

  task automatic test_reset();
    word_t value;
    logic  err;
    bfm.write(Enable, 32'hFFFF_FFFF);
    bfm.write(PendSet, 32'h0F00_000F);
    cycles(1);
    @(negedge clk);
    bfm.req = '{
        valid: 1'b1,
        write: 1'b1,
        addr: PendSet,
        wdata: 32'h1,
        strb: 4'hF,
        src: REG_SRC_APB
    };
    @(posedge clk);
    #2ns;
    rst_n = 1'b0;
    #1ns;
    if (irq.valid !== 1'b0 || bfm.rsp.valid !== 1'b0) fail("outputs active during reset");
    bfm.req = '0;
    cycles(3);
    @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    bfm.access(1'b0, Type, '0, REG_SRC_CORE, 4'hF, value, err);
    if (err || value != 32'hFFFF_FFFF)
      fail($sformatf("TYPE in the first cycle reads 0x%08h", value));
    bfm.expect_read(Enable, 32'h0);
    bfm.expect_read(Pending, 32'h0);
    bfm.expect_read(PrioBase, 32'h0);
    bfm.expect_error(1'b0, VicBase + 16'h40);
    if (irq.valid) fail("interrupt presented after reset");
  endtask

  // Output trace, compared between runs with and without an upset of one copy of the state
  typedef struct packed {
    irq_req_t irq;
    reg_rsp_t rsp;
  } trace_t;

  trace_t trace[$];
  logic tracing = 1'b0;
  int run_cycle;
  int upset_at = -1;
  localparam int unsigned StateW = 4 * NumIrq + 1 + IrqIdW;
  localparam int unsigned PrioW = 3;
  logic [StateW-1:0] upset_word;
  logic [NumIrq-1:0] upset_enable;
  logic [NumIrq-1:0] upset_edge;
  logic [NumIrq*PrioW-1:0] upset_prio;
  bit upset_config;

  always @(posedge clk) begin
    if (tracing) trace.push_back('{irq, bfm.rsp});
  end

  always @(negedge clk) begin
    if (tracing) begin
      run_cycle++;
      if (run_cycle == upset_at && !upset_config) begin
        upset_word = ~dut.u_state.copy_b_q;
        force dut.u_state.copy_b_q = upset_word;
        #1ps release dut.u_state.copy_b_q;
      end
      if (run_cycle == upset_at && upset_config) begin
        upset_enable = ~dut.u_enable.copy_a_q;
        upset_edge   = ~dut.u_edge.copy_b_q;
        upset_prio   = ~dut.u_prio.copy_c_q;
        force dut.u_enable.copy_a_q = upset_enable;
        force dut.u_edge.copy_b_q = upset_edge;
        force dut.u_prio.copy_c_q = upset_prio;
        #1ps;
        release dut.u_enable.copy_a_q;
        release dut.u_edge.copy_b_q;
        release dut.u_prio.copy_c_q;
      end
    end
  end

  task automatic traced_rollback(int at);
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    cycles(2);
    trace.delete();
    run_cycle = 0;
    upset_at  = at;
    tracing   = 1'b1;
    test_rollback();
    cycles(3);
    tracing  = 1'b0;
    upset_at = -1;
  endtask

  // Every bit of one copy flipped in each cycle of the rollback test in turn
  task automatic test_upset();
    trace_t clean[$];
    int length;
    traced_rollback(-1);
    clean  = trace;
    length = run_cycle;
    for (int at = 1; at <= length; at++) begin
      traced_rollback(at);
      if (trace.size() != clean.size()) begin
        fail($sformatf("upset in cycle %0d: %0d trace cycles, expected %0d", at, trace.size(),
                       clean.size()));
      end else begin
        foreach (clean[i]) begin
          if (trace[i] != clean[i]) begin
            fail($sformatf("upset in cycle %0d: outputs differ in cycle %0d", at, i));
            break;
          end
        end
      end
    end
    if (length < 40) fail($sformatf("rollback test ran only %0d cycles", length));
  endtask

  // Every bit of one copy of each configuration register flipped in each cycle in turn
  task automatic test_config_upset();
    upset_config = 1'b1;
    test_upset();
  endtask

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "cycle limit of %0d reached", MaxCycles);
  end

  string test;

  initial begin
    src           = '0;
    vret          = '0;
    release_event = 1'b0;
    rewind        = '0;
    mask          = 1'b0;
    errors        = 0;
    model_enable  = '0;
    model_pending = '0;
    model_prio    = '0;
    rst_n         = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycles(2);

    if (!$value$plusargs("test=%s", test)) test = "priority";
    case (test)
      "priority":   test_priority();
      "edge_level": test_edge_level();
      "ack":        test_ack();
      "mask":       test_mask();
      "rollback":   test_rollback();
      "reset":      test_reset();
      "upset":      test_upset();
      "second_edge": test_second_edge();
      "config_upset": test_config_upset();
      "pend_set_again": test_pend_set_again();
      "reserved":   test_reserved();
      default:      fail($sformatf("unknown test %s", test));
    endcase

    cycles(5);
    if (errors == 0 && bfm.errors == 0) begin
      $display("TEST PASSED: vic %s", test);
    end else begin
      $error("TEST FAILED: vic %s, %0d errors", test, errors + bfm.errors);
    end
    $finish;
  end

endmodule
