#ifndef SK_ACL_REGS_H
#define SK_ACL_REGS_H

#define SK_ACL_ID                    0x0000u
#define SK_ACL_CONFIG0               0x0004u
#define SK_ACL_CONFIG1               0x0008u
#define SK_ACL_STATUS                0x0010u
#define SK_ACL_INT_STATUS            0x0020u
#define SK_ACL_INT_ENABLE            0x0024u
#define SK_ACL_FAIL_ACTION           0x0030u
#define SK_ACL_FAIL_NEXT_HOP         0x0034u
#define SK_ACL_COMMIT                0x0040u
#define SK_ACL_COMMIT_STATUS         0x0044u
#define SK_ACL_DESC_DATA0            0x0050u
#define SK_ACL_DESC_DATA1            0x0054u
#define SK_ACL_DESC_WRITE            0x0058u
#define SK_ACL_REGION_SELECT         0x0060u
#define SK_ACL_REGION_BOUNDS         0x0064u
#define SK_ACL_REGION_STATE          0x0068u
#define SK_ACL_SPILL_STAGE(i)        (0x0080u + 4u * (i))
#define SK_ACL_SPILL_LOAD            0x00C0u
#define SK_ACL_SPILL_DISARM          0x00C4u
#define SK_ACL_SPILL_SELECT          0x00C8u
#define SK_ACL_SPILL_STATE           0x00CCu
#define SK_ACL_DEFAULT_ACTION(p)     (0x0100u + 4u * (p))
#define SK_ACL_COUNTER(n)            (0x0200u + 4u * (n))
#define SK_ACL_SCRUB_CONTROL         0x0300u
#define SK_ACL_SCRUB_PASSES          0x0304u
#define SK_ACL_INJECT                0x0310u
#define SK_ACL_INJECT_POS            0x0314u
#define SK_ACL_CORR_LAST             0x0320u
#define SK_ACL_UE_LOG                0x0330u
#define SK_ACL_UE_LOG_STATUS         0x0334u
#define SK_ACL_STATS_CMD             0x0400u
#define SK_ACL_STATS_STATUS          0x0404u
#define SK_ACL_STATS_PACKETS         0x0408u
#define SK_ACL_STATS_BYTES_LO        0x040Cu
#define SK_ACL_STATS_BYTES_HI        0x0410u
#define SK_ACL_STATS_FLAGS           0x0414u
#define SK_ACL_ROUTE_SELECT(p)       (0x0500u + 4u * (p))
#define SK_ACL_DEFAULT_NEXT_HOP(p)   (0x0600u + 4u * (p))
#define SK_ACL_METER_CMD             0x0700u
#define SK_ACL_METER_CLASS           0x0704u
#define SK_ACL_METER_PEAK_FINISH     0x0708u
#define SK_ACL_METER_COMMIT_FINISH   0x070Cu
#define SK_ACL_METER_APPLY           0x0710u
#define SK_ACL_METER_CONTROL         0x0714u
#define SK_ACL_METER_SWEEP           0x0718u
#define SK_ACL_METER_PEAK_RATE(k)        (0x0800u + 32u * (k))
#define SK_ACL_METER_COMMIT_RATE(k)      (0x0804u + 32u * (k))
#define SK_ACL_METER_PEAK_BURST(k)       (0x0808u + 32u * (k))
#define SK_ACL_METER_COMMIT_BURST(k)     (0x080Cu + 32u * (k))
#define SK_ACL_METER_PROFILE_CONTROL(k)  (0x0810u + 32u * (k))
#define SK_ACL_METER_PEAK_CLOCK(k)       (0x0814u + 32u * (k))
#define SK_ACL_METER_COMMIT_CLOCK(k)     (0x0818u + 32u * (k))

#define SK_ACL_ID_VALUE              0x534B0100u

/* configuration fields */
#define SK_ACL_CONFIG0_PROFILES(v)   ((v) & 0xFFu)
#define SK_ACL_CONFIG0_TREES(v)      (((v) >> 8) & 0xFu)
#define SK_ACL_CONFIG0_LEAF_SIZE(v)  (((v) >> 12) & 0xFu)
#define SK_ACL_CONFIG0_SPILL(v)      (((v) >> 16) & 0xFFu)
#define SK_ACL_CONFIG0_LATENCY(v)    (((v) >> 24) & 0xFFu)
#define SK_ACL_CONFIG1_RULES(v)      ((v) & 0x1FFFFu)
#define SK_ACL_CONFIG1_REGIONS(v)    (((v) >> 17) & 0xFFu)
#define SK_ACL_CONFIG1_ROUTE_TABLES(v) (((v) >> 25) & 0x1Fu)
#define SK_ACL_CONFIG1_LANES(v)      ((((v) >> 30) & 0x3u) + 1u)

/* status and interrupt bits */
#define SK_ACL_STATUS_INIT_DONE      (1u << 0)
#define SK_ACL_STATUS_UPDATE_IDLE    (1u << 1)
#define SK_ACL_INT_COMMIT_REFUSED    (1u << 0)
#define SK_ACL_INT_IMAGE_ERROR       (1u << 1)
#define SK_ACL_INT_UNCORRECTABLE     (1u << 2)
#define SK_ACL_INT_LOG_OVERFLOW      (1u << 3)
#define SK_ACL_INT_STATS_SATURATED   (1u << 4)

/* commit word and status codes */
#define SK_ACL_COMMIT_WORD(profile, mask, spill) \
  (((profile) & 0x3Fu) | (((mask) & 0xFu) << 8) | (((spill) & 1u) << 16))
#define SK_ACL_ROUTE_FORM            (1u << 31)
#define SK_ACL_COMMIT_ROUTE_WORD(table) \
  ((1u << 31) | (((table) & 0xFu) << 24))
#define SK_ACL_COMMIT_OK             0u
#define SK_ACL_COMMIT_NOT_ARMED      1u
#define SK_ACL_COMMIT_REGION_BUSY    2u
#define SK_ACL_COMMIT_ROWS_PENDING   3u
#define SK_ACL_COMMIT_BAD_PROFILE    4u
#define SK_ACL_COMMIT_BAD_MASK       5u
#define SK_ACL_COMMIT_ROUTE_CONFLICT 6u
#define SK_ACL_COMMIT_BAD_TABLE      7u
#define SK_ACL_COMMIT_STATUS_CODE(v)    ((v) & 0xFu)
#define SK_ACL_COMMIT_STATUS_REFUSED(v) (((v) >> 16) & 0xFFFFu)

/* action word, for FAIL_ACTION and DEFAULT_ACTION */
#define SK_ACL_VERDICT_DROP          0u
#define SK_ACL_VERDICT_PERMIT        1u
#define SK_ACL_VERDICT_QUEUE         2u
#define SK_ACL_VERDICT_SOFTWARE      3u
#define SK_ACL_ACTION_WORD(verdict, queue, mirror, rate_class, flow_mark) \
  (((verdict) & 0x3u) | (((queue) & 0x3Fu) << 2) | (((mirror) & 1u) << 8) | \
   (((rate_class) & 0xFu) << 9) | (((flow_mark) & 0xFFFFu) << 13))
#define SK_ACL_ACTION_RESET          0x00000003u

/* descriptor write, region select and spill commands */
#define SK_ACL_DESC_WRITE_WORD(profile, tree) \
  (((profile) & 0x3Fu) | (((tree) & 0x3u) << 8))
#define SK_ACL_DESC_WRITE_ROUTE_WORD(table) \
  ((1u << 31) | (((table) & 0xFu) << 24))
#define SK_ACL_REGION_SELECT_WORD(region, pipeline, mem) \
  (((region) & 0x7Fu) | (((pipeline) & 0x3u) << 8) | (((mem) & 0xFu) << 12))
#define SK_ACL_REGION_BOUNDS_WORD(first, last) \
  (((first) & 0xFFFFu) | (((last) & 0xFFFFu) << 16))
#define SK_ACL_SPILL_LOAD_WORD(entry, owner) \
  (((entry) & 0x3Fu) | (((owner) & 0x3Fu) << 8))
#define SK_ACL_SPILL_DISARM_WORD(entry) ((entry) & 0x3Fu)

/* route selects and next hops */
#define SK_ACL_ROUTE_SELECT_WORD(ipv4_table, ipv4_enable, ipv6_table, ipv6_enable) \
  (((ipv4_table) & 0xFu) | (((ipv4_enable) & 1u) << 7) | \
   (((ipv6_table) & 0xFu) << 8) | (((ipv6_enable) & 1u) << 15))
#define SK_ACL_ROUTE_SELECT_IPV4_TABLE(v)  ((v) & 0xFu)
#define SK_ACL_ROUTE_SELECT_IPV4_ENABLE    (1u << 7)
#define SK_ACL_ROUTE_SELECT_IPV6_TABLE(v)  (((v) >> 8) & 0xFu)
#define SK_ACL_ROUTE_SELECT_IPV6_ENABLE    (1u << 15)
#define SK_ACL_NEXT_HOP(v)           ((v) & 0xFFFFu)

/* region and spill entry states */
#define SK_ACL_REGION_FREE           0u
#define SK_ACL_REGION_ACTIVE         1u
#define SK_ACL_REGION_DRAINING       2u
#define SK_ACL_REGION_STATE_STATE(v)   ((v) & 0x3u)
#define SK_ACL_REGION_STATE_PENDING(v) (((v) >> 16) & 0xFFFFu)
#define SK_ACL_SPILL_STATE_SHADOW    (1u << 0)
#define SK_ACL_SPILL_STATE_ACTIVE    (1u << 1)
#define SK_ACL_SPILL_STATE_DRAINING  (1u << 2)
#define SK_ACL_SPILL_STATE_OWNER(v)  (((v) >> 8) & 0x3Fu)

/* memories named by the image address and the region select */
#define SK_ACL_MEM_CUT0              0u
#define SK_ACL_MEM_CUT1              1u
#define SK_ACL_MEM_SPLIT(level)      (2u + (level))
#define SK_ACL_MEM_LEAF              8u
#define SK_ACL_MEM_ACTION            9u

/* image port address */
#define SK_ACL_IMG_ADDR(target, pipeline, region, offset)                   \
  ((((unsigned long long)(target) & 0xFull) << 36) |                        \
   (((unsigned long long)(pipeline) & 0x3ull) << 34) |                      \
   (((unsigned long long)(region) & 0x7Full) << 27) |                       \
   ((unsigned long long)(offset) & 0x7FFFFFFull))

/* counters */
#define SK_ACL_COUNT_KEYS            0u
#define SK_ACL_COUNT_RESULTS         1u
#define SK_ACL_COUNT_HITS            2u
#define SK_ACL_COUNT_SPILL_HITS      3u
#define SK_ACL_COUNT_MISSES          4u
#define SK_ACL_COUNT_UNCORRECTABLE   5u
#define SK_ACL_COUNT_BAD_KEYS        6u
#define SK_ACL_COUNT_CORRECTED       7u
#define SK_ACL_COUNT_IMAGE_ERRORS    8u
#define SK_ACL_COUNT_COMMIT_REFUSALS 9u
#define SK_ACL_COUNT_LOST_REPORTS    10u
#define SK_ACL_COUNT_ROUTE_HITS      11u
#define SK_ACL_COUNT_ROUTE_MISSES    12u
#define SK_ACL_COUNT_GREEN           13u
#define SK_ACL_COUNT_YELLOW          14u
#define SK_ACL_COUNT_RED             15u

/* memory ids for error logs and injection */
#define SK_ACL_MEM_ID(pipeline, local) (((pipeline) & 0x3u) * 16u + ((local) & 0xFu))
#define SK_ACL_MEM_ID_ACTION         0x40u
#define SK_ACL_MEM_ID_METER(bank)    (0x48u + ((bank) & 0x3u))

/* scrubbing and error injection */
#define SK_ACL_SCRUB_CONTROL_WORD(enable, interval) \
  (((enable) & 1u) | (((interval) & 0xFFFFu) << 16))
#define SK_ACL_INJECT_WORD(mem_id, two, arm) \
  (((mem_id) & 0x7Fu) | (((two) & 1u) << 16) | (((arm) & 1u) << 31))
#define SK_ACL_INJECT_LANE_WORD(mem_id, two, arm, lane) \
  (((mem_id) & 0x7Fu) | (((two) & 1u) << 16) | (((lane) & 1u) << 20) | \
   (((arm) & 1u) << 31))
#define SK_ACL_INJECT_LANE(v)        (((v) >> 20) & 1u)
#define SK_ACL_INJECT_POS_WORD(pos0, pos1) \
  (((pos0) & 0x3FFu) | (((pos1) & 0x3FFu) << 16))

/* CORR_LAST and UE_LOG entries */
#define SK_ACL_ERR_VALID             (1u << 31)
#define SK_ACL_ERR_SCRUB             (1u << 30)
#define SK_ACL_ERR_LANE(v)           (((v) >> 24) & 1u)
#define SK_ACL_ERR_MEM_ID(v)         (((v) >> 16) & 0x7Fu)
#define SK_ACL_ERR_ROW(v)            ((v) & 0xFFFFu)
#define SK_ACL_UE_LOG_COUNT(v)       ((v) & 0xFu)
#define SK_ACL_UE_LOG_LOST(v)        (((v) >> 16) & 0xFFFFu)

/* statistics */
#define SK_ACL_STATS_CMD_WORD(rule_id) ((rule_id) & 0x7FFFu)
#define SK_ACL_STATS_STATUS_BUSY     (1u << 0)
#define SK_ACL_STATS_STATUS_HELD     (1u << 1)
#define SK_ACL_STATS_FLAG_PACKETS    (1u << 0)
#define SK_ACL_STATS_FLAG_BYTES      (1u << 1)

/* meters: commands, profiles and the result sideband */
#define SK_ACL_METER_OP_READ         0u
#define SK_ACL_METER_OP_WRITE        1u
#define SK_ACL_METER_OP_RESET        2u
#define SK_ACL_METER_CMD_WORD(rule_id, op) \
  (((rule_id) & 0x7FFFu) | (((op) & 0x3u) << 16))
#define SK_ACL_METER_CLASS_MASK      0xFu
#define SK_ACL_METER_CONTROL_SWEEP   (1u << 0)
#define SK_ACL_METER_PROFILES        16u
#define SK_ACL_METER_RATE_MASK       0x7FFFFFFFu
#define SK_ACL_METER_BURST_MASK      0x01FFFFFFu
#define SK_ACL_METER_RED_DROP        (1u << 0)
#define SK_ACL_METER_FRACTION_BITS   24u
#define SK_ACL_TUSER_METERED(v)      (((v) >> 32) & 1u)
#define SK_ACL_TUSER_COLOR(v)        (((v) >> 33) & 0x3u)
#define SK_ACL_COLOR_GREEN           0u
#define SK_ACL_COLOR_YELLOW          1u
#define SK_ACL_COLOR_RED             2u

#endif
