// RAS register map
package lth_ras_pkg;
  import lth_pkg::*;

  // Word offsets (byte offset / 4) inside the three register groups
  localparam int unsigned RAS_GROUP_W = 4;
  localparam int unsigned RAS_INDEX_W = APB_ADDR_W - RAS_GROUP_W - 2;

  localparam logic [RAS_GROUP_W-1:0] RAS_GROUP_CONTROL = 4'h0;
  localparam logic [RAS_GROUP_W-1:0] RAS_GROUP_RECORD = 4'h1;
  localparam logic [RAS_GROUP_W-1:0] RAS_GROUP_CE_COUNT = 4'h2;

  localparam logic [RAS_INDEX_W-1:0] RAS_IRQ_STATUS = 6'd0;
  localparam logic [RAS_INDEX_W-1:0] RAS_IRQ_ENABLE = 6'd1;
  localparam logic [RAS_INDEX_W-1:0] RAS_INJECT = 6'd2;
  localparam logic [RAS_INDEX_W-1:0] RAS_POISON_COUNT = 6'd3;
  localparam logic [RAS_INDEX_W-1:0] RAS_DROP_COUNT = 6'd4;

  // Interrupt bits: one per array class, then poisoned fills
  localparam int unsigned RAS_IRQ_W = ARRAY_CLASSES + 1;
  localparam int unsigned RAS_IRQ_POISON_BIT = ARRAY_CLASSES;

  // Counter widths
  localparam int unsigned RAS_CE_COUNT_W = 16;
  localparam int unsigned RAS_EVENT_COUNT_W = 32;

  // Error record fields
  localparam int unsigned RAS_RECORD_VALID_BIT = 31;
  localparam int unsigned RAS_RECORD_OVERFLOW_BIT = 30;
  localparam int unsigned RAS_RECORD_CORRECTED_BIT = 16;

  // INJECT fields
  localparam int unsigned RAS_INJECT_ARM_BIT = 0;
  localparam int unsigned RAS_INJECT_ARRAY_LSB = 4;
  localparam int unsigned RAS_INJECT_ARRAY_W = $bits(lth_array_e);
  localparam int unsigned RAS_INJECT_BIT_LSB = 16;
  localparam int unsigned RAS_INJECT_BIT_W = $bits(lth_inject_t) - $bits(lth_array_e) - 1;

  typedef struct packed {
    logic valid;
    logic overflow;
    logic corrected;
    logic [ERR_LOCATION_W-1:0] location;
  } lth_ras_record_t;

endpackage
