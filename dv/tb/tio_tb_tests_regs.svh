  // Register header
  import "DPI-C" function int unsigned tio_hdr_addr(
    input int unsigned which,
    input int unsigned index
  );
  import "DPI-C" function int unsigned tio_hdr_id_value();
  import "DPI-C" function int unsigned tio_hdr_map_cmd(
    input int unsigned map,
    input int unsigned instr,
    input int unsigned slot,
    input int unsigned kset
  );
  import "DPI-C" function int unsigned tio_hdr_weights(
    input int unsigned low,
    input int unsigned high
  );
  import "DPI-C" function int unsigned tio_hdr_cfg(
    input int unsigned j,
    input int unsigned prio
  );
  import "DPI-C" function int unsigned tio_hdr_status_busy(input int unsigned status);
  import "DPI-C" function int unsigned tio_hdr_rmap_field(
    input int unsigned field,
    input int unsigned word
  );

  // The C register header against the package's map, then one record driven
  // through the header's addresses and fields alone
  class test_regs_header extends test_base;
    function new();
      super.new("regs_header", 1, 8, 40_000);
    endfunction

    function automatic void same(
      input int unsigned which,
      input int unsigned index,
      input int unsigned expected,
      input string       what
    );
      int unsigned seen;

      seen = tio_hdr_addr(which, index);
      if (seen != expected) begin
        fail($sformatf("register header: %s at 0x%04h, the package has 0x%04h", what, seen,
                       expected));
      end
    endfunction

    task automatic map_through_header(
      input int unsigned instr,
      input int unsigned slot,
      input int unsigned kset
    );
      logic [APB_DATA_W-1:0] status;

      do begin
        e.apb.read_ok(APB_ADDR_W'(tio_hdr_addr(1, 0)), status);
      end while (tio_hdr_status_busy(status) != 0);
      e.apb.write_ok(APB_ADDR_W'(tio_hdr_addr(5, 0)), tio_hdr_map_cmd(1, instr, slot, kset));
      do begin
        e.apb.read_ok(APB_ADDR_W'(tio_hdr_addr(1, 0)), status);
      end while (tio_hdr_status_busy(status) != 0);
    endtask

    virtual task body();
      logic [APB_DATA_W-1:0] data;
      longint unsigned       seq;
      int unsigned           mark;

      // Addresses
      same(0, 0, REG_ID, "ID");
      same(1, 0, REG_STATUS, "STATUS");
      same(2, 0, REG_ERROR, "ERROR");
      same(3, 0, REG_UNMAPPED, "UNMAPPED");
      same(4, 0, REG_SPLITS, "SPLITS");
      same(5, 0, REG_MAP_CMD, "MAP_CMD");
      same(6, 0, REG_KW01, "KW01");
      same(7, 0, REG_KW23, "KW23");
      same(8, 0, REG_KW4, "KW4");
      same(9, 0, REG_KCMD, "KCMD");
      for (int unsigned k = 0; k < NUM_KSETS; k++) begin
        same(10, k, KSET_BASE + KSET_STRIDE * k, "KSET_W01");
        same(11, k, KSET_BASE + KSET_STRIDE * k + 4, "KSET_W23");
        same(12, k, KSET_BASE + KSET_STRIDE * k + 8, "KSET_W4");
      end
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        same(13, c, core_reg(c, CORE_INTEREST), "INTEREST");
        same(14, c, core_reg(c, CORE_CFG), "CFG");
        same(15, c, core_reg(c, CORE_THRESHOLD), "THRESHOLD");
        same(16, c, core_reg(c, CORE_CREDIT), "CREDIT");
        same(17, c, core_reg(c, CORE_DROPS), "DROPS");
        same(18, c, core_reg(c, CORE_CONFLATIONS), "CONFLATIONS");
      end
      for (int unsigned s = 0; s < NUM_SLOTS; s += 73) begin
        same(19, s, sub_reg(s), "SUB");
        same(20, s, rmap_reg(s), "RMAP");
      end
      if (tio_hdr_id_value() != ID_VALUE) begin
        fail($sformatf("register header: ID value 0x%08h, the package has 0x%08h",
                       tio_hdr_id_value(), ID_VALUE));
      end

      // One record set up through the header's fields
      e.apb.read_ok(APB_ADDR_W'(tio_hdr_addr(0, 0)), data);
      if (data != tio_hdr_id_value()) begin
        fail($sformatf("ID read 0x%08h through the header", data));
      end
      e.apb.write_ok(APB_ADDR_W'(tio_hdr_addr(6, 0)), tio_hdr_weights(12'hFFF, 12'd7));
      e.apb.write_ok(APB_ADDR_W'(tio_hdr_addr(7, 0)), tio_hdr_weights(12'd3, 12'h800));
      e.apb.write_ok(APB_ADDR_W'(tio_hdr_addr(8, 0)), tio_hdr_weights(12'd5, 0));
      e.apb.write_ok(APB_ADDR_W'(tio_hdr_addr(9, 0)), 32'd6);
      e.apb.read_ok(APB_ADDR_W'(tio_hdr_addr(11, 6)), data);
      map_through_header(1234, 300, 6);
      e.apb.read_ok(APB_ADDR_W'(tio_hdr_addr(20, 300)), data);
      if (tio_hdr_rmap_field(0, data) != 1234 || tio_hdr_rmap_field(1, data) != 6 ||
          tio_hdr_rmap_field(2, data) != 1) begin
        fail($sformatf("RMAP of slot 300 reads 0x%08h through the header's fields", data));
      end
      e.apb.write_ok(APB_ADDR_W'(tio_hdr_addr(13, 5)), 32'h0000_0100);
      e.apb.write_ok(APB_ADDR_W'(tio_hdr_addr(14, 5)), tio_hdr_cfg(3, 2));
      e.apb.write_ok(APB_ADDR_W'(tio_hdr_addr(19, 300)), 32'h0000_0020);
      e.apb.write_ok(APB_ADDR_W'(tio_hdr_addr(16, 5)), 32'd2);

      mark = beats.size();
      seq  = send(OP_UPDATE, SIDE_BID, 8, 4321, 1234, 1'b1);
      e.settle();
      expect_beats(mark, 1, "regs_header");
      check_beat(mark, 5, 1234, seq, "regs_header");
      check_mask(mark, '1, 1'b1, "regs_header first record");
    endtask
  endclass
