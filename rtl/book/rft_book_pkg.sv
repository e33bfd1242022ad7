// Journal entry and walk types of the book unit
package rft_book_pkg;

  // A held entry is at or below its instrument's kept snapshot sequence and
  // left the book alone
  typedef enum logic [2:0] {
    RFT_JOURNAL_APPLIED  = 3'd0,
    RFT_JOURNAL_BUFFERED = 3'd1,
    RFT_JOURNAL_FAILED   = 3'd2,
    RFT_JOURNAL_SHADOW   = 3'd3,
    RFT_JOURNAL_HELD     = 3'd4
  } rft_journal_kind_e;

  // A failed entry is buffered because its operation broke the integrity check
  typedef struct packed {
    rft_pkg::rft_cls_t   cls;
    rft_journal_kind_e   kind;
    rft_pkg::rft_level_t saved;
  } rft_journal_entry_t;

  // Rollback walk of the journal
  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_DRAIN,
    WALK_BACK,
    WALK_SETTLE,
    WALK_FORWARD,
    WALK_FINISH
  } rft_walk_e;

endpackage
