package sk_csr_pkg;

  import sk_pkg::*;

  localparam int CSR_WORD_LSB = 2;
  localparam int CSR_WORD_W = CSR_ADDR_W - CSR_WORD_LSB;
  localparam int CSR_STAGE_INDEX_W = $clog2(SPILL_STAGE_WORDS);
  localparam int CSR_COUNTER_INDEX_W = 4;

  // meter profile k at word CSR_METER_PROFILE / 4 + 8 k + field, for k from 1
  localparam int CSR_METER_FIELD_W = $clog2(CSR_METER_PROFILE_STRIDE / 4);
  localparam int CSR_METER_BLOCK_LSB = CSR_METER_FIELD_W + RATE_CLASS_W;

  // ROUTE_SELECT fields
  localparam int CSR_IPV4_TABLE_LSB = 0;
  localparam int CSR_IPV4_ENABLE_BIT = 7;
  localparam int CSR_IPV6_TABLE_LSB = 8;
  localparam int CSR_IPV6_ENABLE_BIT = 15;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG0,
    REG_CONFIG1,
    REG_STATUS,
    REG_INT_STATUS,
    REG_INT_ENABLE,
    REG_FAIL_ACTION,
    REG_FAIL_NEXT_HOP,
    REG_COMMIT,
    REG_COMMIT_STATUS,
    REG_DESC_DATA0,
    REG_DESC_DATA1,
    REG_DESC_WRITE,
    REG_REGION_SELECT,
    REG_REGION_BOUNDS,
    REG_REGION_STATE,
    REG_SPILL_STAGE,
    REG_SPILL_LOAD,
    REG_SPILL_DISARM,
    REG_SPILL_SELECT,
    REG_SPILL_STATE,
    REG_DEFAULT_ACTION,
    REG_COUNTER,
    REG_SCRUB_CONTROL,
    REG_SCRUB_PASSES,
    REG_INJECT,
    REG_INJECT_POS,
    REG_CORR_LAST,
    REG_UE_LOG,
    REG_UE_LOG_STATUS,
    REG_STATS_CMD,
    REG_STATS_STATUS,
    REG_STATS_PACKETS,
    REG_STATS_BYTES_LO,
    REG_STATS_BYTES_HI,
    REG_STATS_FLAGS,
    REG_ROUTE_SELECT,
    REG_DEFAULT_NEXT_HOP,
    REG_METER_CMD,
    REG_METER_CLASS,
    REG_METER_PEAK_FINISH,
    REG_METER_COMMIT_FINISH,
    REG_METER_APPLY,
    REG_METER_CONTROL,
    REG_METER_SWEEP,
    REG_METER_PEAK_RATE,
    REG_METER_COMMIT_RATE,
    REG_METER_PEAK_BURST,
    REG_METER_COMMIT_BURST,
    REG_METER_PROFILE_CONTROL,
    REG_METER_PEAK_CLOCK,
    REG_METER_COMMIT_CLOCK
  } reg_e;

  // register map, decoded on the word address
  function automatic logic word_is(logic [CSR_WORD_W-1:0] word, logic [CSR_ADDR_W-1:0] offset);
    return word == CSR_WORD_W'(offset >> CSR_WORD_LSB);
  endfunction

  // one register a profile, indexed by the low word bits
  function automatic logic profile_word_is(logic [CSR_WORD_W-1:0] word,
                                           logic [CSR_ADDR_W-1:0] offset);
    return (word >> PROFILE_W) == (CSR_WORD_W'(offset >> CSR_WORD_LSB) >> PROFILE_W);
  endfunction

  // a field of profiles 1 to 15; profile 0 and the last word of each block are unmapped
  function automatic logic meter_field_is(logic [CSR_WORD_W-1:0] word,
                                          logic [CSR_ADDR_W-1:0] offset);
    return (word >> CSR_METER_BLOCK_LSB) ==
        (CSR_WORD_W'(CSR_METER_PROFILE >> CSR_WORD_LSB) >> CSR_METER_BLOCK_LSB) &&
        word[CSR_METER_FIELD_W+:RATE_CLASS_W] != '0 &&
        word[CSR_METER_FIELD_W-1:0] == CSR_METER_FIELD_W'(offset >> CSR_WORD_LSB);
  endfunction

  function automatic logic counter_mapped(logic [CSR_COUNTER_INDEX_W-1:0] index);
    return 32'(index) < COUNTERS;
  endfunction

  function automatic reg_e decode(logic [CSR_WORD_W-1:0] word);
    reg_e register;
    register = REG_NONE;
    if (word_is(word, CSR_ID)) register = REG_ID;
    if (word_is(word, CSR_CONFIG0)) register = REG_CONFIG0;
    if (word_is(word, CSR_CONFIG1)) register = REG_CONFIG1;
    if (word_is(word, CSR_STATUS)) register = REG_STATUS;
    if (word_is(word, CSR_INT_STATUS)) register = REG_INT_STATUS;
    if (word_is(word, CSR_INT_ENABLE)) register = REG_INT_ENABLE;
    if (word_is(word, CSR_FAIL_ACTION)) register = REG_FAIL_ACTION;
    if (word_is(word, CSR_FAIL_NEXT_HOP)) register = REG_FAIL_NEXT_HOP;
    if (word_is(word, CSR_COMMIT)) register = REG_COMMIT;
    if (word_is(word, CSR_COMMIT_STATUS)) register = REG_COMMIT_STATUS;
    if (word_is(word, CSR_DESC_DATA0)) register = REG_DESC_DATA0;
    if (word_is(word, CSR_DESC_DATA1)) register = REG_DESC_DATA1;
    if (word_is(word, CSR_DESC_WRITE)) register = REG_DESC_WRITE;
    if (word_is(word, CSR_REGION_SELECT)) register = REG_REGION_SELECT;
    if (word_is(word, CSR_REGION_BOUNDS)) register = REG_REGION_BOUNDS;
    if (word_is(word, CSR_REGION_STATE)) register = REG_REGION_STATE;
    if ((word >> CSR_STAGE_INDEX_W) ==
        (CSR_WORD_W'(CSR_SPILL_STAGE >> CSR_WORD_LSB) >> CSR_STAGE_INDEX_W)) begin
      register = REG_SPILL_STAGE;
    end
    if (word_is(word, CSR_SPILL_LOAD)) register = REG_SPILL_LOAD;
    if (word_is(word, CSR_SPILL_DISARM)) register = REG_SPILL_DISARM;
    if (word_is(word, CSR_SPILL_SELECT)) register = REG_SPILL_SELECT;
    if (word_is(word, CSR_SPILL_STATE)) register = REG_SPILL_STATE;
    if (profile_word_is(word, CSR_DEFAULT_ACTION)) register = REG_DEFAULT_ACTION;
    if ((word >> CSR_COUNTER_INDEX_W) ==
        (CSR_WORD_W'(CSR_COUNTERS >> CSR_WORD_LSB) >> CSR_COUNTER_INDEX_W) &&
        counter_mapped(
            word[CSR_COUNTER_INDEX_W-1:0]
        )) begin
      register = REG_COUNTER;
    end
    if (word_is(word, CSR_SCRUB_CONTROL)) register = REG_SCRUB_CONTROL;
    if (word_is(word, CSR_SCRUB_PASSES)) register = REG_SCRUB_PASSES;
    if (word_is(word, CSR_INJECT)) register = REG_INJECT;
    if (word_is(word, CSR_INJECT_POS)) register = REG_INJECT_POS;
    if (word_is(word, CSR_CORR_LAST)) register = REG_CORR_LAST;
    if (word_is(word, CSR_UE_LOG)) register = REG_UE_LOG;
    if (word_is(word, CSR_UE_LOG_STATUS)) register = REG_UE_LOG_STATUS;
    if (word_is(word, CSR_STATS_CMD)) register = REG_STATS_CMD;
    if (word_is(word, CSR_STATS_STATUS)) register = REG_STATS_STATUS;
    if (word_is(word, CSR_STATS_PACKETS)) register = REG_STATS_PACKETS;
    if (word_is(word, CSR_STATS_BYTES_LO)) register = REG_STATS_BYTES_LO;
    if (word_is(word, CSR_STATS_BYTES_HI)) register = REG_STATS_BYTES_HI;
    if (word_is(word, CSR_STATS_FLAGS)) register = REG_STATS_FLAGS;
    if (profile_word_is(word, CSR_ROUTE_SELECT)) register = REG_ROUTE_SELECT;
    if (profile_word_is(word, CSR_DEFAULT_NEXT_HOP)) register = REG_DEFAULT_NEXT_HOP;
    if (word_is(word, CSR_METER_CMD)) register = REG_METER_CMD;
    if (word_is(word, CSR_METER_CLASS)) register = REG_METER_CLASS;
    if (word_is(word, CSR_METER_PEAK_FINISH)) register = REG_METER_PEAK_FINISH;
    if (word_is(word, CSR_METER_COMMIT_FINISH)) register = REG_METER_COMMIT_FINISH;
    if (word_is(word, CSR_METER_APPLY)) register = REG_METER_APPLY;
    if (word_is(word, CSR_METER_CONTROL)) register = REG_METER_CONTROL;
    if (word_is(word, CSR_METER_SWEEP)) register = REG_METER_SWEEP;
    if (meter_field_is(word, CSR_METER_PEAK_RATE)) register = REG_METER_PEAK_RATE;
    if (meter_field_is(word, CSR_METER_COMMIT_RATE)) register = REG_METER_COMMIT_RATE;
    if (meter_field_is(word, CSR_METER_PEAK_BURST)) register = REG_METER_PEAK_BURST;
    if (meter_field_is(word, CSR_METER_COMMIT_BURST)) register = REG_METER_COMMIT_BURST;
    if (meter_field_is(word, CSR_METER_PROFILE_CONTROL)) register = REG_METER_PROFILE_CONTROL;
    if (meter_field_is(word, CSR_METER_PEAK_CLOCK)) register = REG_METER_PEAK_CLOCK;
    if (meter_field_is(word, CSR_METER_COMMIT_CLOCK)) register = REG_METER_COMMIT_CLOCK;
    return register;
  endfunction

  function automatic route_select_t select_from_word(logic [31:0] data);
    route_select_t select;
    select.ipv4_table  = data[CSR_IPV4_TABLE_LSB+:ROUTE_TABLE_W];
    select.ipv4_enable = data[CSR_IPV4_ENABLE_BIT];
    select.ipv6_table  = data[CSR_IPV6_TABLE_LSB+:ROUTE_TABLE_W];
    select.ipv6_enable = data[CSR_IPV6_ENABLE_BIT];
    return select;
  endfunction

  function automatic logic [31:0] select_to_word(route_select_t select);
    logic [31:0] data;
    data = '0;
    data[CSR_IPV4_TABLE_LSB+:ROUTE_TABLE_W] = select.ipv4_table;
    data[CSR_IPV4_ENABLE_BIT] = select.ipv4_enable;
    data[CSR_IPV6_TABLE_LSB+:ROUTE_TABLE_W] = select.ipv6_table;
    data[CSR_IPV6_ENABLE_BIT] = select.ipv6_enable;
    return data;
  endfunction

  function automatic logic read_only(reg_e register);
    return register inside {REG_ID, REG_CONFIG0, REG_CONFIG1, REG_STATUS, REG_COMMIT_STATUS,
                            REG_REGION_STATE, REG_SPILL_STATE, REG_COUNTER, REG_SCRUB_PASSES,
                            REG_CORR_LAST, REG_UE_LOG, REG_UE_LOG_STATUS, REG_STATS_STATUS,
                            REG_STATS_PACKETS, REG_STATS_BYTES_LO, REG_STATS_BYTES_HI,
                            REG_STATS_FLAGS, REG_METER_SWEEP, REG_METER_PEAK_CLOCK,
                            REG_METER_COMMIT_CLOCK};
  endfunction

  function automatic logic write_only(reg_e register);
    return register inside {REG_COMMIT, REG_DESC_WRITE, REG_SPILL_LOAD, REG_SPILL_DISARM,
                            REG_STATS_CMD, REG_METER_CMD, REG_METER_APPLY};
  endfunction

endpackage
