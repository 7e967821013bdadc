// Single-port macro kinds of the PDK and the choice among them
package tio_ram_pkg;

  // Macro kinds
  localparam int unsigned NUM_KINDS = 15;
  localparam int unsigned KIND_256X256 = 0;
  localparam int unsigned KIND_256X128 = 1;
  localparam int unsigned KIND_256X64 = 2;
  localparam int unsigned KIND_256X34 = 3;
  localparam int unsigned KIND_256X32 = 4;
  localparam int unsigned KIND_2048X39 = 5;
  localparam int unsigned KIND_128X64 = 6;
  localparam int unsigned KIND_512X8 = 7;
  localparam int unsigned KIND_64X256 = 8;
  localparam int unsigned KIND_64X28 = 9;
  localparam int unsigned KIND_64X25 = 10;
  localparam int unsigned KIND_64X22 = 11;
  localparam int unsigned KIND_64X21 = 12;
  localparam int unsigned KIND_64X20 = 13;
  localparam int unsigned KIND_32X46 = 14;

  // A wrapper left at this value picks its kind itself
  localparam int unsigned KIND_AUTO = NUM_KINDS;

  // Macro shapes and areas in square microns, scaled by 1,000, from the
  // Liberty files. The areas only steer the choice of kind.
  localparam int unsigned KIND_ADDR_W[NUM_KINDS] = '{8, 8, 8, 8, 8, 11, 7, 9, 6, 6, 6, 6, 6, 6, 5};
  localparam int unsigned KIND_DATA_W[NUM_KINDS] = '{
      256,
      128,
      64,
      34,
      32,
      39,
      64,
      8,
      256,
      28,
      25,
      22,
      21,
      20,
      46
  };
  localparam int unsigned KIND_AREA[NUM_KINDS] = '{
      2751883,
      1375941,
      687971,
      365484,
      343985,
      3353857,
      343985,
      171993,
      1517411,
      75247,
      67185,
      59122,
      56435,
      53748,
      61810
  };

  // No limit on the rows of macros
  localparam int unsigned ANY_ROWS = 32'hffff_ffff;

  function automatic int unsigned ceil_div(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Kind with the least total area for an array of depth x width bits in at
  // most max_rows rows of macros. The first kind of least area wins, so the
  // order of the table above breaks ties.
  function automatic int unsigned best_kind(input int unsigned depth, input int unsigned width,
                                            input int unsigned max_rows);
    int unsigned best;
    int unsigned rows;
    longint unsigned best_area;
    longint unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      rows = ceil_div(depth, 1 << KIND_ADDR_W[kind]);
      area = longint'(rows) * longint'(ceil_div(width, KIND_DATA_W[kind])) *
          longint'(KIND_AREA[kind]);
      if (rows <= max_rows && area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
