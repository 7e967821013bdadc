// Row and header layout of the level book
package tio_obb_levels_pkg;

  import tio_obb_pkg::*;

  localparam int unsigned NUM_SIDES = 2;

  // Exhaustion is judged against the trigger's sixteen levels
  localparam int unsigned EXHAUSTED_BELOW = NUM_EVENT_LEVELS;

  typedef struct packed {
    price_t price;
    qty_t   qty;
    count_t count;
  } book_level_t;

  typedef book_level_t [NUM_ROW_LEVELS-1:0] side_row_t;

  // One bit per level of a row, level 0 at bit 0
  typedef logic [NUM_ROW_LEVELS-1:0] level_mask_t;

  typedef struct packed {
    nlevels_t levels;
    deep_t    deep;
  } side_header_t;

  // The sides are indexed by side_e
  typedef struct packed {
    logic                         unbuilt;
    logic                         marked;
    logic                         posted;
    side_header_t [NUM_SIDES-1:0] sides;
  } book_header_t;

  localparam book_header_t HEADER_UNBUILT = '{
      unbuilt: 1'b1,
      marked: 1'b0,
      posted: 1'b0,
      sides: '0
  };

  function automatic event_qty_t event_qty(input qty_t qty);
    return (qty > qty_t'({EVENT_QTY_W{1'b1}})) ? '1 : qty[EVENT_QTY_W-1:0];
  endfunction

endpackage
