// Book window: unlisted register bits, and copies behind malformed messages

// BOOK_SEL and CTRL writes with unlisted bits set. BOOK_SEL keeps bits 16
// and 11:0 only, and its range check looks at INSTR alone, so a write with
// bits 15:12 set still selects an instrument below 4,096.
class test_book_sel_fields extends test_base;
  localparam int unsigned INSTR = 5;
  localparam int unsigned OTHER = 6;
  localparam logic [APB_DATA_W-1:0] FIELDS = 32'h0001_0FFF;
  localparam longint unsigned BASE = 64'hB00C_0000;

  int unsigned price[2][$];
  int unsigned qty[2][$];

  function new();
    super.new("book_sel_fields", 32, 200, 100_000);
  endfunction

  // The copy must be the side as the stimulus built it
  function automatic void compare(
    input book_t copy,
    input side_e side,
    input string what
  );
    int unsigned n;

    n = price[side].size();
    if (copy.n != n || copy.deep != 0 || copy.unbuilt || copy.marked || copy.posted) begin
      fail($sformatf("%s: N=%0d D=%0d unbuilt=%0d marked=%0d posted=%0d, expected N=%0d and no flag",
                     what, copy.n, copy.deep, copy.unbuilt, copy.marked, copy.posted, n));
    end
    for (int unsigned level = 0; level < NUM_EVENT_LEVELS; level++) begin
      if (copy.price[level] != (level < n ? price[side][level] : 0) ||
          copy.qty[level] != (level < n ? qty[side][level] : 0) ||
          copy.count[level] != (level < n ? 1 : 0)) begin
        fail($sformatf("%s: level %0d reads price %0d qty %0d count %0d", what, level,
                       copy.price[level], copy.qty[level], copy.count[level]));
      end
    end
  endfunction

  virtual task body();
    logic [APB_DATA_W-1:0] writes[$];
    logic [APB_DATA_W-1:0] value;
    logic                  slverr;
    side_e                 side;
    book_t                 copy;

    e.build(INSTR);
    e.build(OTHER);
    for (int unsigned index = 0; index < 3; index++) begin
      price[SIDE_BID].push_back(700 - index);
      qty[SIDE_BID].push_back(11 + index);
      void'(e.add(INSTR, SIDE_BID, BASE + index, 700 - index, 11 + index));
    end
    for (int unsigned index = 0; index < 2; index++) begin
      price[SIDE_ASK].push_back(705 + index);
      qty[SIDE_ASK].push_back(21 + index);
      void'(e.add(INSTR, SIDE_ASK, BASE + 16 + index, 705 + index, 21 + index));
    end
    void'(e.add(OTHER, SIDE_ASK, BASE + 32, 900, 99));
    e.settle();

    // Every unlisted bit, with SIDE ask and bid, then each group alone
    writes = '{32'hFFFF_F005, 32'hFFFE_F005, 32'h0001_F005, 32'h0000_1005, 32'h8001_0005,
               32'h0002_0005};
    foreach (writes[index]) begin
      e.select_book(OTHER, side_e'(~writes[index][16]));
      e.apb.write(REG_BOOK_SEL, writes[index], slverr);
      if (slverr !== 1'b0) begin
        fail($sformatf("BOOK_SEL write of 0x%08h gave PSLVERR", writes[index]));
      end
      e.apb.read_ok(REG_BOOK_SEL, value);
      if (value !== (writes[index] & FIELDS)) begin
        fail($sformatf("BOOK_SEL reads 0x%08h after a write of 0x%08h, expected 0x%08h", value,
                       writes[index], writes[index] & FIELDS));
      end
      side = side_e'(writes[index][16]);
      e.read_book(copy);
      compare(copy, side, $sformatf("copy after BOOK_SEL 0x%08h", writes[index]));
    end

    // CTRL keeps IRQ_EN alone
    foreach (writes[index]) begin
      e.apb.write_ok(REG_CTRL, writes[index] | 32'h1);
      e.apb.read_ok(REG_CTRL, value);
      if (value !== 32'h1) begin
        fail($sformatf("CTRL reads 0x%08h after a write of 0x%08h", value, writes[index] | 32'h1));
      end
      e.apb.write_ok(REG_CTRL, writes[index] & ~32'h1);
      e.apb.read_ok(REG_CTRL, value);
      if (value !== 32'h0) begin
        fail($sformatf("CTRL reads 0x%08h after a write of 0x%08h", value, writes[index] & ~32'h1));
      end
    end
  endtask
endclass

// Window writes just behind ADDs and a malformed message on the same side.
// A malformed message without TLAST is dropped at the port and takes no
// input buffer entry, so the copy may still miss the two messages before
// it. One with TLAST takes an entry and is one of the two. Each round sends
// two or three ADDs that insert at level 0 and a malformed message back to
// back, and sets the write up 0 to 9 cycles after the first ADD's
// handshake. From the handshake cycles in the log, the testbench works out
// how many ADDs the copy must and may hold and checks N and level 0, and
// the model checks the whole copy.
class test_window_malformed extends test_base;
  localparam int unsigned INSTR = 400;
  localparam int unsigned LEVELS = 4;
  localparam int unsigned TOP = 1000;
  localparam int unsigned DELAYS = 10;
  localparam int unsigned KINDS = 3;
  localparam logic [OPCODE_W-1:0] BAD_OPCODE = 4'hB;
  localparam longint unsigned BASE = 64'h3A1F_0000;

  longint unsigned next_id;

  function new();
    super.new("window_malformed", 100, 800, 200_000);
  endfunction

  function automatic longint unsigned fresh();
    next_id++;
    return next_id;
  endfunction

  virtual task body();
    longint unsigned ids[$];
    int unsigned     first;
    int unsigned     adds;
    bit              with_last;
    longint unsigned setup;
    longint unsigned done;
    int unsigned     buffered;
    int unsigned     lowest;
    int unsigned     highest;
    int unsigned     held;
    int unsigned     edge_rounds;
    int unsigned     missed[4];
    book_t           copy;
    accept_t         item;

    next_id = BASE;
    edge_rounds = 0;
    missed = '{0, 0, 0, 0};
    snapshot();
    e.build(INSTR);
    for (int unsigned index = 0; index < LEVELS; index++) begin
      void'(e.add(INSTR, SIDE_BID, fresh(), TOP - index, 10));
    end
    e.settle();

    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      for (int unsigned delay = 0; delay < DELAYS; delay++) begin
        adds      = kind == 0 ? 2 : 3;
        with_last = kind == 2;
        first     = accepted.size();
        ids.delete();

        // The last ADD leaves its packet open when the malformed message
        // closes it
        for (int unsigned index = 0; index < adds; index++) begin
          ids.push_back(fresh());
          void'(e.add(INSTR, SIDE_BID, ids[index], TOP + 1 + index, 50 + index,
                      !(with_last && index == adds - 1), 0));
        end
        void'(e.send(e.make(BAD_OPCODE, INSTR, SIDE_BID, fresh(), TOP + 9, 1), with_last, 0));

        while (accepted.size() <= first) begin
          e.cycles(1);
        end
        e.cycles(delay);
        e.select_book(INSTR, SIDE_BID);
        e.cycles(1);
        setup = apb_setup_cycle;
        done  = apb_done_cycle;
        e.read_book(copy);
        e.settle();

        // Walking back from the newest message before the setup cycle, the
        // copy may miss every message up to the second one that took a
        // buffer entry, and must hold the ADDs older than that.
        lowest   = 0;
        highest  = 0;
        buffered = 0;
        for (int index = int'(accepted.size()) - 1; index >= int'(first); index--) begin
          item = accepted[index];
          if (item.cycle <= done && !malformed(item.data)) begin
            highest++;
          end
          if (item.cycle < setup) begin
            if (buffered >= 2 && !malformed(item.data)) begin
              lowest++;
            end
            if (!malformed(item.data) || item.last) begin
              buffered++;
            end
          end
        end

        if (copy.n < LEVELS + lowest || copy.n > LEVELS + highest) begin
          fail($sformatf("kind %0d delay %0d: copy with N=%0d, expected %0d to %0d", kind, delay,
                         copy.n, LEVELS + lowest, LEVELS + highest));
        end else begin
          held = copy.n - LEVELS;
          missed[adds - held]++;
          if (copy.price[0] != (held == 0 ? TOP : TOP + held) ||
              copy.qty[0] != (held == 0 ? 10 : 50 + held - 1)) begin
            fail($sformatf("kind %0d delay %0d: copy with N=%0d has level 0 at %0d, quantity %0d",
                           kind, delay, copy.n, copy.price[0], copy.qty[0]));
          end
        end

        // The probe: both ADDs and the dropped message before the setup
        // cycle, the dropped one just before it
        if (kind == 0 && accepted.size() == first + 3 && accepted[first + 2].cycle < setup &&
            setup - accepted[first + 2].cycle <= 2) begin
          edge_rounds++;
        end

        foreach (ids[index]) begin
          void'(e.delete_order(INSTR, ids[index]));
        end
        e.settle();
      end
    end

    $display("window_malformed: copies missing 0, 1, 2 and 3 ADDs: %0d %0d %0d %0d, %0d rounds set up just after the dropped message",
             missed[0], missed[1], missed[2], missed[3], edge_rounds);
    if (edge_rounds == 0) begin
      fail("no write was set up within two cycles after a malformed message behind two ADDs");
    end
    expect_counter(CNT_MALFORMED, KINDS * DELAYS, "window_malformed");
    expect_counter(CNT_NOT_FOUND, 0, "window_malformed");
  endtask
endclass
