// Unit testbench of the order table at the default size, or with +buckets=256
// at the smallest size, where the bank is a single tile
module tb_orders;
  timeunit 1ps; timeprecision 1ps;

  int unsigned buckets;
  bit          run_large;
  bit          run_small;

  tb_orders_core #(
    .INSTRUMENTS(4096),
    .BUCKETS    (4096)
  ) u_large (
    .i_run(run_large)
  );

  tb_orders_core #(
    .INSTRUMENTS(1024),
    .BUCKETS    (256)
  ) u_small (
    .i_run(run_small)
  );

  initial begin
    if (!$value$plusargs("buckets=%d", buckets)) begin
      buckets = 4096;
    end
    if (buckets != 4096 && buckets != 256) begin
      $fatal(1, "+buckets=%0d: only 4096 and 256 are built", buckets);
    end
    run_large = buckets == 4096;
    run_small = buckets == 256;
  end

endmodule
