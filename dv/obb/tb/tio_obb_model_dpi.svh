// Reference model imports. Within a cycle the testbench calls them in the
// order reset, message, apb_setup, apb, beat, irq.

`ifndef TIO_OBB_MODEL_DPI_SVH
`define TIO_OBB_MODEL_DPI_SVH

// i_rst_n low in this cycle. The sizes are the top level's parameters.
import "DPI-C" function void tio_obb_model_reset(
  input longint unsigned cycle,
  input int unsigned instruments,
  input int unsigned buckets
);

// Handshake on the message port, w0 is i_s_tdata[31:0]
import "DPI-C" function void tio_obb_model_message(
  input longint unsigned cycle,
  input int unsigned w7,
  input int unsigned w6,
  input int unsigned w5,
  input int unsigned w4,
  input int unsigned w3,
  input int unsigned w2,
  input int unsigned w1,
  input int unsigned w0,
  input int unsigned last
);

// Setup phase of an APB transfer (psel high, penable low)
import "DPI-C" function void tio_obb_model_apb_setup(
  input longint unsigned cycle,
  input int unsigned write,
  input int unsigned addr,
  input int unsigned wdata
);

// Completed APB transfer (psel, penable and pready all high)
import "DPI-C" function void tio_obb_model_apb(
  input longint unsigned cycle,
  input int unsigned write,
  input int unsigned addr,
  input int unsigned wdata,
  input int unsigned rdata,
  input int unsigned slverr
);

// Handshake on the event port, w0 is o_m_tdata[31:0]
import "DPI-C" function void tio_obb_model_beat(
  input longint unsigned cycle,
  input int unsigned w3,
  input int unsigned w2,
  input int unsigned w1,
  input int unsigned w0,
  input int unsigned last
);

// o_irq, every cycle out of reset
import "DPI-C" function void tio_obb_model_irq(
  input longint unsigned cycle,
  input int unsigned irq
);

// End of test. Pass drained = 1 when the testbench waited with the output
// ready until tio_obb_model_events_owed() returned zero.
import "DPI-C" function void tio_obb_model_final(
  input longint unsigned cycle,
  input int unsigned drained
);

import "DPI-C" function int unsigned tio_obb_model_errors();
import "DPI-C" function int unsigned tio_obb_model_checks();
import "DPI-C" function int unsigned tio_obb_model_events_owed();

// Stimulus helpers. They read the model's state to build stimulus and are
// never the expected value of a check.
import "DPI-C" function int unsigned tio_obb_model_live_orders();
import "DPI-C" function int unsigned tio_obb_model_bucket(
  input int unsigned bank,
  input longint unsigned order_id
);
import "DPI-C" function int unsigned tio_obb_model_bucket_count(
  input int unsigned bank,
  input int unsigned bucket
);
import "DPI-C" function int unsigned tio_obb_model_recovery_level();

// Recovery pops that met a post try of a full FIFO, and the most recovery
// states that the model kept at once
import "DPI-C" function int unsigned tio_obb_model_recovery_meets();
import "DPI-C" function int unsigned tio_obb_model_recovery_states();

`endif
