// Job records and read tags of the refill unit
package tce_refill_pkg;
  import tce_pkg::*;

  localparam int ID_W = 2;
  localparam int LS_JOBS = 1 << ID_W;

  // LS job record
  typedef struct packed {
    logic excise;
    logic interp;
    logic use_excised;
    logic [LINK_W-1:0] link;
    logic [ANT_W-1:0] ant;
    logic [1:0] stream;
    logic [SLOT_W-1:0] slot;
    logic [1:0] iter;
    logic [COUNT_W-1:0] known_count;
    logic [TONE_W-1:0] last_known;
  } record_t;

  // Read tag, from the LS port request to the arrival of its data
  typedef struct packed {
    logic valid;
    logic excise;
    logic interp;
    logic pre;
    logic [2:0] pre_lane;
    logic [ID_W-1:0] id;
    logic [WORD_W-1:0] group;
    logic first;
    logic last;
    logic exc_en;
  } read_tag_t;

endpackage
