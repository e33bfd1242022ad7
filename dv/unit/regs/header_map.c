/* Register map of sw/rft_regs.h, one "NAME 0xVALUE" line per macro and per instance */
#include <stdio.h>

#include "rft_regs.h"

/* The header has no leg count, and three is the widest build */
#define LEGS 3u

#define LINE(name) line(#name, (unsigned long)(name))

static void line(const char *name, unsigned long value) { printf("%s 0x%08lx\n", name, value); }

static void indexed(const char *name, unsigned index, unsigned long value) {
  printf("%s(%u) 0x%08lx\n", name, index, value);
}

static void threshold(const char *name, unsigned spread, unsigned direction, unsigned long value) {
  printf("%s(%u,%u) 0x%08lx\n", name, spread, direction, value);
}

static const char *const counter_names[RFT_CNT_COUNT] = {
    "RFT_CNT_FRAME_GOOD_A",          "RFT_CNT_FRAME_GOOD_B",        "RFT_CNT_FRAME_GOOD_S",
    "RFT_CNT_FRAME_BAD_A",           "RFT_CNT_FRAME_BAD_B",         "RFT_CNT_FRAME_BAD_S",
    "RFT_CNT_HEADER_DROP_A",         "RFT_CNT_HEADER_DROP_B",       "RFT_CNT_HEADER_DROP_S",
    "RFT_CNT_MALFORMED_A",           "RFT_CNT_MALFORMED_B",         "RFT_CNT_MALFORMED_S",
    "RFT_CNT_APPLIED",               "RFT_CNT_SHADOW",              "RFT_CNT_DUPLICATE",
    "RFT_CNT_AHEAD",                 "RFT_CNT_GAP",                 "RFT_CNT_EXPIRY",
    "RFT_CNT_OVERFLOW_A",            "RFT_CNT_OVERFLOW_B",          "RFT_CNT_ECC_CORRECTED",
    "RFT_CNT_ECC_UNCORRECTED",       "RFT_CNT_INTEGRITY_FAIL",      "RFT_CNT_ROLLBACK",
    "RFT_CNT_JOURNAL_FULL",          "RFT_CNT_SNAP_APPLIED",        "RFT_CNT_SNAP_REJECTED_OLD",
    "RFT_CNT_SNAP_REJECTED_AHEAD",   "RFT_CNT_SNAP_REJECTED_JOURNAL", "RFT_CNT_SNAP_IGNORED",
    "RFT_CNT_SNAP_MALFORMED",        "RFT_CNT_POOL_DISCARD",        "RFT_CNT_WINDOW_DROP",
    "RFT_CNT_JOB",                   "RFT_CNT_COALESCED",           "RFT_CNT_DECISION",
    "RFT_CNT_DECISION_DROPPED",      "RFT_CNT_RETRACT",             "RFT_CNT_NOTIFICATION",
    "RFT_CNT_SNAP_NO_ROOM"};

static const unsigned counter_values[RFT_CNT_COUNT] = {
    RFT_CNT_FRAME_GOOD_A,        RFT_CNT_FRAME_GOOD_B,          RFT_CNT_FRAME_GOOD_S,
    RFT_CNT_FRAME_BAD_A,         RFT_CNT_FRAME_BAD_B,           RFT_CNT_FRAME_BAD_S,
    RFT_CNT_HEADER_DROP_A,       RFT_CNT_HEADER_DROP_B,         RFT_CNT_HEADER_DROP_S,
    RFT_CNT_MALFORMED_A,         RFT_CNT_MALFORMED_B,           RFT_CNT_MALFORMED_S,
    RFT_CNT_APPLIED,             RFT_CNT_SHADOW,                RFT_CNT_DUPLICATE,
    RFT_CNT_AHEAD,               RFT_CNT_GAP,                   RFT_CNT_EXPIRY,
    RFT_CNT_OVERFLOW_A,          RFT_CNT_OVERFLOW_B,            RFT_CNT_ECC_CORRECTED,
    RFT_CNT_ECC_UNCORRECTED,     RFT_CNT_INTEGRITY_FAIL,        RFT_CNT_ROLLBACK,
    RFT_CNT_JOURNAL_FULL,        RFT_CNT_SNAP_APPLIED,          RFT_CNT_SNAP_REJECTED_OLD,
    RFT_CNT_SNAP_REJECTED_AHEAD, RFT_CNT_SNAP_REJECTED_JOURNAL, RFT_CNT_SNAP_IGNORED,
    RFT_CNT_SNAP_MALFORMED,      RFT_CNT_POOL_DISCARD,          RFT_CNT_WINDOW_DROP,
    RFT_CNT_JOB,                 RFT_CNT_COALESCED,             RFT_CNT_DECISION,
    RFT_CNT_DECISION_DROPPED,    RFT_CNT_RETRACT,               RFT_CNT_NOTIFICATION,
    RFT_CNT_SNAP_NO_ROOM};

int main(void) {
  unsigned c, i, s, d, l, k;

  /* Sizes and block registers */
  LINE(RFT_INSTRUMENTS);
  LINE(RFT_SPREADS);
  LINE(RFT_CHANNELS);
  LINE(RFT_DIRECTIONS);
  LINE(RFT_STALE_WORDS);
  LINE(RFT_ID);
  LINE(RFT_ID_VALUE);
  LINE(RFT_BUILD);
  line("RFT_BUILD(calendar)", ((2u << RFT_BUILD_LEGS_SHIFT) & RFT_BUILD_LEGS_MASK) |
                                  ((0u << RFT_BUILD_RATIO_SHIFT) & RFT_BUILD_RATIO_MASK));
  line("RFT_BUILD(ratio)", ((3u << RFT_BUILD_LEGS_SHIFT) & RFT_BUILD_LEGS_MASK) |
                               ((1u << RFT_BUILD_RATIO_SHIFT) & RFT_BUILD_RATIO_MASK));
  LINE(RFT_CONTROL);
  LINE(RFT_CONTROL_DECISIONS_ENABLE_SHIFT);
  LINE(RFT_CONTROL_DECISIONS_ENABLE_MASK);
  LINE(RFT_STATUS);
  LINE(RFT_STATUS_ROLLBACK_ACTIVE_SHIFT);
  LINE(RFT_STATUS_ROLLBACK_ACTIVE_MASK);
  LINE(RFT_GAP_TIMEOUT);
  LINE(RFT_GAP_TIMEOUT_RESET);
  LINE(RFT_DURATION_LIMIT);
  LINE(RFT_DURATION_LIMIT_MASK);
  LINE(RFT_DURATION_LIMIT_RESET);

  /* Top of book */
  LINE(RFT_TOB_SELECT);
  LINE(RFT_TOB_SELECT_INSTRUMENT_SHIFT);
  LINE(RFT_TOB_SELECT_INSTRUMENT_MASK);
  LINE(RFT_TOB_SELECT_SIDE_SHIFT);
  LINE(RFT_TOB_SELECT_SIDE_MASK);
  LINE(RFT_TOB_PRICE);
  LINE(RFT_TOB_QUANTITY);

  /* Channels and sequence view */
  LINE(RFT_CHANNEL_BASE);
  LINE(RFT_CHANNEL_STRIDE);
  LINE(RFT_CHANNEL_CTRL_ENABLE_SHIFT);
  LINE(RFT_CHANNEL_CTRL_ENABLE_MASK);
  LINE(RFT_CHANNEL_PORTS_INCREMENTAL_SHIFT);
  LINE(RFT_CHANNEL_PORTS_INCREMENTAL_MASK);
  LINE(RFT_CHANNEL_PORTS_SNAPSHOT_SHIFT);
  LINE(RFT_CHANNEL_PORTS_SNAPSHOT_MASK);
  LINE(RFT_SEQ_BASE);
  LINE(RFT_SEQ_STRIDE);
  LINE(RFT_CHANNEL_STATE);
  for (c = 0; c < RFT_CHANNELS; c++) {
    indexed("RFT_CHANNEL_CTRL", c, RFT_CHANNEL_CTRL(c));
    indexed("RFT_CHANNEL_PORTS", c, RFT_CHANNEL_PORTS(c));
    indexed("RFT_CHANNEL_GROUP", c, RFT_CHANNEL_GROUP(c));
    indexed("RFT_SEQ_EXPECTED", c, RFT_SEQ_EXPECTED(c));
    indexed("RFT_SEQ_COMMIT", c, RFT_SEQ_COMMIT(c));
    indexed("RFT_SEQ_FLOOR", c, RFT_SEQ_FLOOR(c));
    indexed("RFT_SEQ_REWIND_FLOOR", c, RFT_SEQ_REWIND_FLOOR(c));
    indexed("RFT_CHANNEL_STATE_STARTED_SHIFT", c, RFT_CHANNEL_STATE_STARTED_SHIFT(c));
    indexed("RFT_CHANNEL_STATE_GAP_RUNNING_SHIFT", c, RFT_CHANNEL_STATE_GAP_RUNNING_SHIFT(c));
  }

  /* Counters */
  LINE(RFT_COUNTER_BASE);
  LINE(RFT_COUNTER_STRIDE);
  LINE(RFT_CNT_COUNT);
  for (k = 0; k < RFT_CNT_COUNT; k++) {
    line(counter_names[k], counter_values[k]);
    printf("RFT_COUNTER(%s) 0x%08lx\n", counter_names[k],
           (unsigned long)RFT_COUNTER(counter_values[k]));
  }

  /* Stale map */
  LINE(RFT_STALE_BASE);
  for (i = 0; i < RFT_STALE_WORDS; i++) indexed("RFT_STALE", i, RFT_STALE(i));

  /* Instruments */
  LINE(RFT_INSTRUMENT_BASE);
  LINE(RFT_INSTRUMENT_STRIDE);
  LINE(RFT_INSTRUMENT_CHANNEL_SHIFT);
  LINE(RFT_INSTRUMENT_CHANNEL_MASK);
  LINE(RFT_INSTRUMENT_ENABLE_SHIFT);
  LINE(RFT_INSTRUMENT_ENABLE_MASK);
  for (i = 0; i < RFT_INSTRUMENTS; i++) indexed("RFT_INSTRUMENT", i, RFT_INSTRUMENT(i));

  /* Spread table */
  LINE(RFT_SPREAD_BASE);
  LINE(RFT_SPREAD_STRIDE);
  LINE(RFT_SPREAD_CTRL_ENABLE_SHIFT);
  LINE(RFT_SPREAD_CTRL_ENABLE_MASK);
  LINE(RFT_SPREAD_CTRL_LISTED_ENABLE_SHIFT);
  LINE(RFT_SPREAD_CTRL_LISTED_ENABLE_MASK);
  LINE(RFT_SPREAD_LEGS_LISTED_SHIFT);
  LINE(RFT_SPREAD_LEGS_LISTED_MASK);
  for (l = 0; l < LEGS; l++) {
    indexed("RFT_SPREAD_LEGS_LEG_SHIFT", l, RFT_SPREAD_LEGS_LEG_SHIFT(l));
    indexed("RFT_SPREAD_LEGS_LEG_MASK", l, RFT_SPREAD_LEGS_LEG_MASK(l));
    indexed("RFT_SPREAD_RATIOS_LEG_SHIFT", l, RFT_SPREAD_RATIOS_LEG_SHIFT(l));
    indexed("RFT_SPREAD_RATIOS_LEG_MASK", l, RFT_SPREAD_RATIOS_LEG_MASK(l));
  }
  for (s = 0; s < RFT_SPREADS; s++) {
    indexed("RFT_SPREAD_CTRL", s, RFT_SPREAD_CTRL(s));
    indexed("RFT_SPREAD_LEGS", s, RFT_SPREAD_LEGS(s));
    indexed("RFT_SPREAD_RATIOS", s, RFT_SPREAD_RATIOS(s));
  }

  /* Thresholds */
  LINE(RFT_DIR_BUY);
  LINE(RFT_DIR_SELL);
  LINE(RFT_THRESHOLD_BASE);
  LINE(RFT_THRESHOLD_STRIDE);
  LINE(RFT_THRESHOLD_DIR_STRIDE);
  LINE(RFT_THRESHOLD_CTRL_ENABLE_SHIFT);
  LINE(RFT_THRESHOLD_CTRL_ENABLE_MASK);
  LINE(RFT_THRESHOLD_LIMIT_HI_MASK);
  LINE(RFT_THRESHOLD_QUANTITY_MASK);
  for (s = 0; s < RFT_SPREADS; s++) {
    for (d = 0; d < RFT_DIRECTIONS; d++) {
      threshold("RFT_THRESHOLD_CTRL", s, d, RFT_THRESHOLD_CTRL(s, d));
      threshold("RFT_THRESHOLD_LIMIT_LO", s, d, RFT_THRESHOLD_LIMIT_LO(s, d));
      threshold("RFT_THRESHOLD_LIMIT_HI", s, d, RFT_THRESHOLD_LIMIT_HI(s, d));
      threshold("RFT_THRESHOLD_MIN", s, d, RFT_THRESHOLD_MIN(s, d));
      threshold("RFT_THRESHOLD_MAX", s, d, RFT_THRESHOLD_MAX(s, d));
    }
  }

  /* Output beats */
  LINE(RFT_BEAT_TYPE_SHIFT);
  LINE(RFT_BEAT_DECISION);
  LINE(RFT_BEAT_RETRACT);
  LINE(RFT_BEAT_NOTIFY);
  return 0;
}
