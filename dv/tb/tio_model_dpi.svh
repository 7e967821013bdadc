// Reference model imports, called within a cycle in the order reset, event, apb, beat, arb

`ifndef TIO_MODEL_DPI_SVH
`define TIO_MODEL_DPI_SVH

// i_rst_n low in this cycle
import "DPI-C" function void tio_model_reset(input longint unsigned cycle);

// Stream handshake on the event port, w0 is i_s_tdata[31:0]
import "DPI-C" function void tio_model_event(
  input longint unsigned cycle,
  input int unsigned w3,
  input int unsigned w2,
  input int unsigned w1,
  input int unsigned w0,
  input int unsigned last
);

// Setup phase of an APB transfer (psel high, penable low)
import "DPI-C" function void tio_model_apb_setup(input longint unsigned cycle);

// Completed APB transfer (psel, penable and pready all high). Bit 0 of write
// is PWRITE. Set bit 4 as well when a write has PSTRB other than 4'hF, so
// that the model expects PSLVERR for it.
import "DPI-C" function void tio_model_apb(
  input longint unsigned cycle,
  input int unsigned write,
  input int unsigned addr,
  input int unsigned wdata,
  input int unsigned rdata,
  input int unsigned slverr
);

// Stream handshake on the delivery port, w0 is o_m_tdata[31:0]
import "DPI-C" function void tio_model_beat(
  input longint unsigned cycle,
  input int unsigned dest,
  input int unsigned w3,
  input int unsigned w2,
  input int unsigned w1,
  input int unsigned w0,
  input int unsigned last
);

// o_arb_* outputs, every cycle out of reset
import "DPI-C" function void tio_model_arb(
  input longint unsigned cycle,
  input int unsigned staged,
  input int unsigned credit,
  input int unsigned grant,
  input int unsigned room
);

// End of test. Pass drained = 1 when credits were given and the testbench
// waited until tio_model_beats_owed() returned zero.
import "DPI-C" function void tio_model_final(
  input longint unsigned cycle,
  input int unsigned drained
);

import "DPI-C" function int unsigned tio_model_errors();
import "DPI-C" function int unsigned tio_model_checks();
import "DPI-C" function int unsigned tio_model_beats_owed();

// Records of a core that may be pending, staged one included
import "DPI-C" function int unsigned tio_model_pending(input int unsigned core);

`endif
