// Testbench components for the book-event trigger
package tio_tb_pkg;
  timeunit 1ps;
  timeprecision 1ps;

  import tio_pkg::*;

  `include "tio_model_dpi.svh"

  // Shared log
  typedef struct {
    longint unsigned    cycle;
    logic [CORE_W-1:0]  dest;
    logic [TDATA_W-1:0] data;
  } beat_t;

  longint unsigned cycle_count;
  longint unsigned release_cycle;
  bit              out_of_reset;
  longint unsigned cycle_limit;
  beat_t           beats[$];
  longint unsigned closing_cycles[$];
  longint unsigned event_count;
  int unsigned     sv_errors;
  bit              watch_tready;
  bit              traffic_started;
  int unsigned     checks_before_traffic;

  // Port log for the cycle-exact tests: accepted events, completed register
  // writes without PSLVERR, and grants
  typedef struct {
    longint unsigned cycle;
    longint unsigned seq;
  } accept_t;

  typedef struct {
    longint unsigned       cycle;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
  } write_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     core;
  } grant_t;

  accept_t         accept_log[$];
  write_t          write_log[$];
  grant_t          grant_log[$];

  function automatic void fail(input string message);
    sv_errors++;
    $display("ERROR %s (cycle %0d)", message, cycle_count);
  endfunction

  // Event and beat fields
  function automatic logic [TDATA_W-1:0] event_data(
    input opcode_e         opcode,
    input side_e           side,
    input int unsigned     level,
    input int unsigned     qty,
    input int unsigned     instr,
    input longint unsigned seq,
    input bit              junk
  );
    logic [TDATA_W-1:0] data;

    data = junk ? {$urandom, $urandom, $urandom, $urandom} : '0;
    data[EV_OPCODE_LSB+:2]       = opcode;
    data[EV_SIDE_BIT]            = side;
    data[EV_LEVEL_LSB+:LEVEL_W]  = level[LEVEL_W-1:0];
    data[EV_QTY_LSB+:QTY_W]      = qty[QTY_W-1:0];
    data[EV_INSTR_LSB+:INSTR_W]  = instr[INSTR_W-1:0];
    data[EV_SEQ_LSB+:SEQ_W]      = seq[SEQ_W-1:0];
    return data;
  endfunction

  function automatic int unsigned beat_instr(input beat_t beat);
    return int'(beat.data[BEAT_INSTR_LSB+:INSTR_W]);
  endfunction

  function automatic longint unsigned beat_seq(input beat_t beat);
    return longint'(beat.data[BEAT_SEQ_LSB+:SEQ_W]);
  endfunction

  function automatic logic [MASK_W-1:0] beat_mask(input beat_t beat);
    return beat.data[BEAT_MASK_LSB+:MASK_W];
  endfunction

  function automatic bit beat_resync(input beat_t beat);
    return beat.data[BEAT_RESYNC_BIT];
  endfunction

  // Register addresses
  function automatic logic [APB_ADDR_W-1:0] core_reg(
    input int unsigned           core,
    input logic [APB_ADDR_W-1:0] offset
  );
    return CORE_BASE + APB_ADDR_W'(core * CORE_STRIDE) + offset;
  endfunction

  function automatic logic [APB_ADDR_W-1:0] kset_reg(
    input int unsigned kset,
    input int unsigned offset
  );
    return KSET_BASE + APB_ADDR_W'(kset * KSET_STRIDE + offset);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] sub_reg(input int unsigned slot);
    return SUB_BASE + APB_ADDR_W'(4 * slot);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] rmap_reg(input int unsigned slot);
    return RMAP_BASE + APB_ADDR_W'(4 * slot);
  endfunction

  function automatic logic [APB_DATA_W-1:0] map_cmd(
    input bit          map,
    input int unsigned instr,
    input int unsigned slot,
    input int unsigned kset
  );
    logic [APB_DATA_W-1:0] value;

    value        = '0;
    value[11:0]  = instr[INSTR_W-1:0];
    value[24:16] = slot[SLOT_W-1:0];
    value[30:28] = kset[KSET_W-1:0];
    value[31]    = map;
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] cfg_value(
    input int unsigned j,
    input int unsigned prio
  );
    logic [APB_DATA_W-1:0] value;

    value      = '0;
    value[2:0] = j[2:0];
    value[5:4] = prio[1:0];
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] weight_pair(
    input int low,
    input int high
  );
    logic [APB_DATA_W-1:0] value;

    value        = '0;
    value[11:0]  = low[WEIGHT_W-1:0];
    value[27:16] = high[WEIGHT_W-1:0];
    return value;
  endfunction

  // APB4 master with the register sequences
  class apb_master extends tio_apb_pkg::tio_apb_master #(virtual tio_tb_apb_if, APB_ADDR_W, APB_DATA_W);
    function new(input virtual tio_tb_apb_if vif);
      super.new(vif);
    endfunction

    virtual function void error(input string message);
      fail(message);
    endfunction

    task automatic transfer(
      input  bit                    write,
      input  logic [APB_ADDR_W-1:0] addr,
      input  logic [APB_DATA_W-1:0] wdata,
      input  logic [3:0]            strb,
      output logic [APB_DATA_W-1:0] rdata,
      output logic                  slverr
    );
      bit done;

      access(write, addr, wdata, strb, rdata, slverr, done);
    endtask

    // Register sequences
    task automatic wait_map_idle();
      logic [APB_DATA_W-1:0] status;

      do begin
        read_ok(REG_STATUS, status);
      end while (status[1] !== 1'b0);
    endtask

    task automatic map(
      input int unsigned instr,
      input int unsigned slot,
      input int unsigned kset
    );
      wait_map_idle();
      write_ok(REG_MAP_CMD, map_cmd(1'b1, instr, slot, kset));
      wait_map_idle();
    endtask

    task automatic unmap(input int unsigned instr);
      wait_map_idle();
      write_ok(REG_MAP_CMD, map_cmd(1'b0, instr, 0, 0));
      wait_map_idle();
    endtask

    task automatic kernel(
      input int unsigned kset,
      input int          w0,
      input int          w1,
      input int          w2,
      input int          w3,
      input int          w4
    );
      write_ok(REG_KW01, weight_pair(w0, w1));
      write_ok(REG_KW23, weight_pair(w2, w3));
      write_ok(REG_KW4, weight_pair(w4, 0));
      write_ok(REG_KCMD, APB_DATA_W'(kset));
    endtask

    task automatic subscribe(
      input int unsigned           core,
      input int unsigned           slot,
      input logic [MASK_W-1:0]     levels,
      input int unsigned           j,
      input logic [DIFF_W-1:0]     threshold,
      input int unsigned           prio
    );
      logic [APB_DATA_W-1:0] sub;

      write_ok(core_reg(core, CORE_INTEREST), levels);
      write_ok(core_reg(core, CORE_CFG), cfg_value(j, prio));
      write_ok(core_reg(core, CORE_THRESHOLD), threshold);
      read_ok(sub_reg(slot), sub);
      sub[core] = 1'b1;
      write_ok(sub_reg(slot), sub);
    endtask

    task automatic credit(
      input int unsigned core,
      input int unsigned count
    );
      write_ok(core_reg(core, CORE_CREDIT), APB_DATA_W'(count));
    endtask
  endclass

  // Level event driver
  typedef struct {
    logic [TDATA_W-1:0] data;
    bit                 last;
    int unsigned        gap;
  } stream_item_t;

  class event_driver;
    virtual tio_tb_axis_if vif;
    stream_item_t          items[$];
    bit                    busy;
    bit                    abort;
    int unsigned           gap_percent;
    int unsigned           gap_max;

    function new(input virtual tio_tb_axis_if vif);
      this.vif    = vif;
      gap_percent = 0;
      gap_max     = 1;
    endfunction

    // Idle cycles ahead of the next event, zero for full rate
    function automatic int unsigned draw_gap();
      if (gap_percent == 0 || $urandom_range(99, 0) >= gap_percent) begin
        return 0;
      end
      return $urandom_range(gap_max, 1);
    endfunction

    function automatic void push(
      input logic [TDATA_W-1:0] data,
      input bit                 last,
      input int                 gap
    );
      stream_item_t item;

      item.data = data;
      item.last = last;
      item.gap  = gap < 0 ? draw_gap() : gap;
      items.push_back(item);
    endfunction

    task automatic drive_idle();
      vif.tvalid <= 1'b0;
      vif.tdata  <= {$urandom, $urandom, $urandom, $urandom};
      vif.tlast  <= 1'($urandom);
      @(posedge vif.i_clk);
    endtask

    task automatic run();
      stream_item_t item;

      vif.tdest <= '0;
      forever begin
        if (items.size() == 0) begin
          abort = 1'b0;
          drive_idle();
        end else begin
          item = items.pop_front();
          busy = 1'b1;
          repeat (item.gap) begin
            drive_idle();
          end

          if (!abort) begin
            vif.tvalid <= 1'b1;
            vif.tdata  <= item.data;
            vif.tlast  <= item.last;
            do begin
              @(posedge vif.i_clk);
            end while (vif.tready !== 1'b1 && !abort);
          end
          busy = 1'b0;
        end
      end
    endtask

    // Drops every queued event and the one on the port, for a reset
    function automatic void flush();
      items.delete();
      abort = 1'b1;
    endfunction

    task automatic wait_idle();
      while (items.size() != 0 || busy) begin
        @(posedge vif.i_clk);
      end
    endtask
  endclass

  // Delivery stream sink
  class beat_sink;
    virtual tio_tb_axis_if vif;
    int unsigned           ready_percent;

    function new(input virtual tio_tb_axis_if vif);
      this.vif      = vif;
      ready_percent = 100;
    endfunction

    task automatic run();
      forever begin
        vif.tready <= ready_percent >= 100 || $urandom_range(99, 0) < ready_percent;
        @(posedge vif.i_clk);
      end
    endtask
  endclass

  // Components of one test run
  class env;
    apb_master       apb;
    event_driver     events;
    beat_sink        sink;
    virtual tio_tb_axis_if clock_vif;
    virtual tio_tb_ctl_if  ctl_vif;
    longint unsigned seq;

    // Cycles from a closing handshake until its records are known to the
    // model, with margin over the latency target
    localparam int unsigned SETTLE_CYCLES = 40;

    function new(
      input virtual tio_tb_ctl_if  ctl_vif,
      input virtual tio_tb_apb_if  apb_vif,
      input virtual tio_tb_axis_if event_vif,
      input virtual tio_tb_axis_if beat_vif
    );
      apb       = new(apb_vif);
      events    = new(event_vif);
      sink      = new(beat_vif);
      clock_vif = event_vif;
      this.ctl_vif = ctl_vif;
      // Start below 2^32 so that the sequence numbers cross a word boundary
      seq       = 64'hFFFF_FF00;
    endfunction

    task automatic start();
      ctl_vif.rst_n <= 1'b0;
      apb.start();
      fork
        events.run();
        sink.run();
      join_none
    endtask

    task automatic cycles(input int unsigned count);
      repeat (count) begin
        @(posedge clock_vif.i_clk);
      end
    endtask

    // Queue one event with the next sequence number, which is returned
    function automatic longint unsigned send(
      input opcode_e     opcode,
      input side_e       side,
      input int unsigned level,
      input int unsigned qty,
      input int unsigned instr,
      input bit          last,
      input int          gap = -1,
      input bit          junk = 1'b0
    );
      // Model checks of the setup (mostly STATUS polls) are not counted
      if (!traffic_started) begin
        traffic_started       = 1'b1;
        checks_before_traffic = tio_model_checks();
      end
      seq += 1;
      events.push(event_data(opcode, side, level, qty, instr, seq, junk), last, gap);
      return seq;
    endfunction

    // Holds reset for the given cycles and returns in the first cycle out of
    // it. The caller must not have an APB transfer in flight.
    task automatic reset(input int unsigned count);
      events.flush();
      ctl_vif.rst_n <= 1'b0;
      cycles(count);
      ctl_vif.rst_n <= 1'b1;
    endtask

    task automatic wait_owed();
      while (tio_model_beats_owed() != 0) begin
        @(posedge clock_vif.i_clk);
      end
    endtask

    // Wait until every queued event has entered and the model owes no beat
    task automatic settle();
      events.wait_idle();
      cycles(SETTLE_CYCLES);
      wait_owed();
    endtask

    task automatic drain();
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        apb.credit(core, 2048);
      end
      settle();
      cycles(4 * SETTLE_CYCLES);
      wait_owed();
    endtask
  endclass

endpackage
