/* Elwha-DBA register map */

#ifndef ELW_REGS_H
#define ELW_REGS_H

/* Field masks are given in place, so a field reads as (value & MASK) >> SHIFT. */

/* Registers */
#define ELW_ID                 0x0000U
#define ELW_BUILD              0x0004U
#define ELW_CONTROL            0x0008U
#define ELW_STATUS             0x000CU
#define ELW_MAP_LEAD           0x0010U
#define ELW_MAP_DEADLINE       0x0014U
#define ELW_DRIFT_MARGIN       0x0018U
#define ELW_QUANTUM            0x001CU
#define ELW_ROUND_LIMIT        0x0020U
#define ELW_AGE_LIMIT          0x0024U
#define ELW_FILTER_COUNT       0x0028U
#define ELW_FRONTHAUL_MARGIN   0x002CU
#define ELW_REPORT_POLL        0x0030U
#define ELW_DISCOVERY          0x0034U
#define ELW_DISCOVERY_WINDOW   0x0038U
#define ELW_RANGING            0x003CU
#define ELW_COMMIT             0x0040U
#define ELW_COMMIT_STATUS      0x0044U
#define ELW_FRAME              0x0048U
#define ELW_NEXT_FRAME         0x004CU
#define ELW_IRQ_STATUS         0x0050U
#define ELW_IRQ_MASK           0x0054U
#define ELW_EVENT_LO           0x0058U
#define ELW_EVENT_HI           0x005CU
#define ELW_EVENT_STATUS       0x0060U
#define ELW_DISCOVERY_LENGTH   0x0064U
#define ELW_RANGING_WINDOW     0x0068U
#define ELW_EVENT_DATA         0x006CU
#define ELW_TOD_SECONDS_LO     0x0070U
#define ELW_TOD_SECONDS_HI     0x0074U
#define ELW_TOD_NANOSECONDS    0x0078U
#define ELW_TOD_FRAME          0x007CU
#define ELW_PPS_SECONDS_LO     0x0080U
#define ELW_PPS_SECONDS_HI     0x0084U
#define ELW_PPS_NANOSECONDS    0x0088U
#define ELW_PPS_COUNT          0x008CU
#define ELW_WINDOW_DEFERRED    0x0090U
#define ELW_WINDOW_FORCED      0x0094U
#define ELW_ITEMS_SUSPENDED    0x0098U
#define ELW_COMMIT_FRAME       0x009CU

/* ID and BUILD */
#define ELW_ID_VALUE                    0x454C5744U
#define ELW_BUILD_CHANNELS_SHIFT        0U
#define ELW_BUILD_CHANNELS_MASK         0x00000003U
#define ELW_BUILD_VERSION_SHIFT         8U
#define ELW_BUILD_VERSION_MASK          0x0000FF00U

/* CONTROL */
#define ELW_CONTROL_ENABLE_SHIFT        0U
#define ELW_CONTROL_ENABLE_MASK         0x00000001U

/* STATUS */
#define ELW_STATUS_ENABLED_SHIFT        0U
#define ELW_STATUS_ENABLED_MASK         0x00000001U
#define ELW_STATUS_WORD_UP_SHIFT        1U
#define ELW_STATUS_WORD_UP_MASK         0x00000002U
#define ELW_STATUS_TIME_VALID_SHIFT     2U
#define ELW_STATUS_TIME_VALID_MASK      0x00000004U
#define ELW_STATUS_COMMIT_PENDING_SHIFT 3U
#define ELW_STATUS_COMMIT_PENDING_MASK  0x00000008U
#define ELW_STATUS_LEAD_REFUSED_SHIFT   4U
#define ELW_STATUS_LEAD_REFUSED_MASK    0x00000010U

/* Configuration registers and their ranges */
#define ELW_MAP_LEAD_SHIFT              0U
#define ELW_MAP_LEAD_MASK               0x0000000FU
#define ELW_MAP_LEAD_MIN                2U
#define ELW_MAP_LEAD_MAX                8U
#define ELW_MAP_DEADLINE_SHIFT          0U
#define ELW_MAP_DEADLINE_MASK           0x0001FFFFU
#define ELW_MAP_DEADLINE_MIN            1000U
#define ELW_MAP_DEADLINE_MAX            70000U
#define ELW_DRIFT_MARGIN_SHIFT          0U
#define ELW_DRIFT_MARGIN_MASK           0x00000007U
#define ELW_DRIFT_MARGIN_MIN            1U
#define ELW_DRIFT_MARGIN_MAX            7U
#define ELW_QUANTUM_SHIFT               0U
#define ELW_QUANTUM_MASK                0x0000FFFFU
#define ELW_ROUND_LIMIT_SHIFT           0U
#define ELW_ROUND_LIMIT_MASK            0x0000000FU
#define ELW_ROUND_LIMIT_MIN             1U
#define ELW_ROUND_LIMIT_MAX             8U
#define ELW_AGE_LIMIT_SHIFT             0U
#define ELW_AGE_LIMIT_MASK              0x000000FFU
#define ELW_FILTER_COUNT_SHIFT          0U
#define ELW_FILTER_COUNT_MASK           0x0000000FU
#define ELW_FILTER_COUNT_MIN            1U
#define ELW_FILTER_COUNT_MAX            15U
#define ELW_FRONTHAUL_MARGIN_SHIFT      0U
#define ELW_FRONTHAUL_MARGIN_MASK       0x0000FFFFU

/* REPORT_POLL */
#define ELW_REPORT_POLL_INTERVAL_SHIFT  0U
#define ELW_REPORT_POLL_INTERVAL_MASK   0x000000FFU
#define ELW_REPORT_POLL_WORDS_SHIFT     16U
#define ELW_REPORT_POLL_WORDS_MASK      0xFFFF0000U

/* DISCOVERY, DISCOVERY_WINDOW, DISCOVERY_LENGTH and RANGING_WINDOW, all shadowed */
#define ELW_DISCOVERY_ENABLE_SHIFT      0U
#define ELW_DISCOVERY_ENABLE_MASK       0x00000001U
#define ELW_DISCOVERY_PERIOD_SHIFT      8U
#define ELW_DISCOVERY_PERIOD_MASK       0x0000FF00U
#define ELW_DISCOVERY_DEFERRAL_SHIFT    16U
#define ELW_DISCOVERY_DEFERRAL_MASK     0x00070000U
#define ELW_DISCOVERY_WINDOW_OFFSET_SHIFT 0U
#define ELW_DISCOVERY_WINDOW_OFFSET_MASK  0x0000FFFFU
#define ELW_DISCOVERY_WINDOW_OFFSET_MAX   48599U
#define ELW_DISCOVERY_LENGTH_SHIFT        0U
#define ELW_DISCOVERY_LENGTH_MASK         0x0007FFFFU
#define ELW_DISCOVERY_LENGTH_MAX          291600U
#define ELW_RANGING_WINDOW_OFFSET_SHIFT   0U
#define ELW_RANGING_WINDOW_OFFSET_MASK    0x0000FFFFU
#define ELW_RANGING_WINDOW_OFFSET_MAX     48599U
#define ELW_RANGING_WINDOW_LENGTH_SHIFT   16U
#define ELW_RANGING_WINDOW_LENGTH_MASK    0xFFFF0000U

/* RANGING and COMMIT */
#define ELW_RANGING_ONU_SHIFT           0U
#define ELW_RANGING_ONU_MASK            0x000000FFU
#define ELW_RANGING_CHANNEL_SHIFT       8U
#define ELW_RANGING_CHANNEL_MASK        0x00000100U
#define ELW_RANGING_QUEUE_DEPTH         16U
#define ELW_COMMIT_REQUEST_SHIFT        0U
#define ELW_COMMIT_REQUEST_MASK         0x00000001U
#define ELW_COMMIT_STATUS_CODE_SHIFT    0U
#define ELW_COMMIT_STATUS_CODE_MASK     0x0000000FU

/* COMMIT_FRAME gives E, taken as NEXT_FRAME plus this many frames when the checks start */
#define ELW_COMMIT_FRAME_AHEAD          17U

/* Commit status codes */
#define ELW_COMMIT_OK                   0U
#define ELW_COMMIT_PENDING              1U
#define ELW_COMMIT_PERIODIC_ORDER       2U
#define ELW_COMMIT_PERIODIC_OVERLAP     3U
#define ELW_COMMIT_CARRIED_TAIL         4U
#define ELW_COMMIT_SERVICE_RATE         5U
#define ELW_COMMIT_SERVICE_BURST        6U
#define ELW_COMMIT_ONU_RANGE            7U
#define ELW_COMMIT_PROFILE_OFFSET       8U
#define ELW_COMMIT_WINDOW_CAPACITY      9U

/* Interrupt causes in IRQ_STATUS and IRQ_MASK */
#define ELW_IRQ_EVENT_FIFO              0x00000001U
#define ELW_IRQ_EVENT_DROP              0x00000002U
#define ELW_IRQ_COMMIT                  0x00000004U
#define ELW_IRQ_MAP_FALLBACK            0x00000008U
#define ELW_IRQ_MAP_LOST                0x00000010U
#define ELW_IRQ_MISSING_BURST           0x00000020U
#define ELW_IRQ_DEADLINE_MISS           0x00000040U
#define ELW_IRQ_TIME                    0x00000080U

/* EVENT_LO, EVENT_HI, EVENT_STATUS and EVENT_DATA */
#define ELW_EVENT_LO_VALID_SHIFT        31U
#define ELW_EVENT_LO_VALID_MASK         0x80000000U
#define ELW_EVENT_LO_TYPE_SHIFT         16U
#define ELW_EVENT_LO_TYPE_MASK          0x00FF0000U
#define ELW_EVENT_LO_ID_SHIFT           0U
#define ELW_EVENT_LO_ID_MASK            0x0000FFFFU
#define ELW_EVENT_HI_FRAME_SHIFT        0U
#define ELW_EVENT_HI_FRAME_MASK         0x0000FFFFU
#define ELW_EVENT_STATUS_LEVEL_SHIFT    0U
#define ELW_EVENT_STATUS_LEVEL_MASK     0x0000FFFFU
#define ELW_EVENT_STATUS_DROPPED_SHIFT  16U
#define ELW_EVENT_STATUS_DROPPED_MASK   0xFFFF0000U
#define ELW_EVENT_DATA_SHIFT            0U
#define ELW_EVENT_DATA_MASK             0x000FFFFFU

/* EVENT_DATA of EVT_RANGING_RESULT and EVT_RANGING_SILENT */
#define ELW_EVENT_DATA_OFFSET_SHIFT     0U
#define ELW_EVENT_DATA_OFFSET_MASK      0x0007FFFFU
#define ELW_EVENT_DATA_CHANNEL_SHIFT    19U
#define ELW_EVENT_DATA_CHANNEL_MASK     0x00080000U

/* WINDOW_DEFERRED, WINDOW_FORCED and ITEMS_SUSPENDED, one saturating count per channel */
#define ELW_COUNT_CHANNEL0_SHIFT        0U
#define ELW_COUNT_CHANNEL0_MASK         0x0000FFFFU
#define ELW_COUNT_CHANNEL1_SHIFT        16U
#define ELW_COUNT_CHANNEL1_MASK         0xFFFF0000U

/* Event types */
#define ELW_EVT_COMMIT_DONE             0x01U
#define ELW_EVT_COMMIT_REFUSED          0x02U
#define ELW_EVT_LEAD_REFUSED            0x03U
#define ELW_EVT_MAP_FALLBACK            0x10U
#define ELW_EVT_MAP_LOST                0x11U
#define ELW_EVT_BUILD_OVERRUN           0x12U
#define ELW_EVT_FIXED_DROPPED           0x13U
#define ELW_EVT_GRANT_REFUNDED          0x14U
#define ELW_EVT_ITEM_SUSPENDED          0x15U
#define ELW_EVT_REPORT_DROPPED          0x20U
#define ELW_EVT_INFLIGHT_LOST           0x21U
#define ELW_EVT_MISSING_BURST           0x30U
#define ELW_EVT_UNEXPECTED_DELIM        0x31U
#define ELW_EVT_EQD_UPDATE              0x32U
#define ELW_EVT_RANGING_RESULT          0x33U
#define ELW_EVT_WINDOW_DEFERRED         0x34U
#define ELW_EVT_WINDOW_FORCED           0x35U
#define ELW_EVT_RANGING_REQUEUED        0x36U
#define ELW_EVT_RANGING_SILENT          0x37U
#define ELW_EVT_DEADLINE_MISS           0x40U
#define ELW_EVT_BOOKING_LOST            0x41U
#define ELW_EVT_TIMELINE_RESTART        0x50U
#define ELW_EVT_TIME_STEP               0x51U

/* Verdict reason codes */
#define ELW_REASON_ADMITTED             0U
#define ELW_REASON_UNKNOWN_QUEUE        1U
#define ELW_REASON_MALFORMED            2U
#define ELW_REASON_TIME_INVALID         3U
#define ELW_REASON_TIME_STEPPED         4U
#define ELW_REASON_DEADLINE_PAST        5U
#define ELW_REASON_BEYOND_HORIZON       6U
#define ELW_REASON_NO_ROOM              7U
#define ELW_REASON_BLOCKED              8U
#define ELW_REASON_RATE_EXCEEDED        9U
#define ELW_REASON_BLOCKING_CHANGED     10U

/* Fronthaul limits of the periodic tables */
#define ELW_FH_QUEUES                   64U
#define ELW_FH_REGIONS_PER_QUEUE        4U

/* Time registers. Reading a _LO word latches the rest of its group. */
#define ELW_TOD_SECONDS_HI_MASK         0x0000FFFFU
#define ELW_TOD_NANOSECONDS_VALID_SHIFT 31U
#define ELW_TOD_NANOSECONDS_VALID_MASK  0x80000000U
#define ELW_TOD_NANOSECONDS_NS_SHIFT    0U
#define ELW_TOD_NANOSECONDS_NS_MASK     0x3FFFFFFFU
#define ELW_PPS_SECONDS_HI_MASK         0x0000FFFFU
#define ELW_PPS_NANOSECONDS_MASK        0x3FFFFFFFU
#define ELW_PPS_COUNT_MASK              0x000000FFU

/* Table windows. Word k of entry i is at BASE + i * STRIDE + 4 * k. */
#define ELW_PROFILE_BASE                0x1000U
#define ELW_PROFILE_STRIDE              8U
#define ELW_PROFILE_ENTRIES             4U
#define ELW_COUNTERS_BASE               0x1100U
#define ELW_COUNTERS_STRIDE             4U
#define ELW_COUNTERS_ENTRIES            8U
#define ELW_FRONTHAUL_BASE              0x1400U
#define ELW_FRONTHAUL_STRIDE            16U
#define ELW_FRONTHAUL_ENTRIES           ELW_FH_QUEUES
#define ELW_ONU_BASE                    0x2000U
#define ELW_ONU_STRIDE                  4U
#define ELW_ONU_ENTRIES                 256U
#define ELW_ONU_STATS_BASE              0x2400U
#define ELW_ONU_STATS_STRIDE            4U
#define ELW_ONU_STATS_ENTRIES           258U
#define ELW_PERIODIC_BASE(channel)      (0x3000U + 0x0400U * (channel))
#define ELW_PERIODIC_STRIDE             8U
#define ELW_PERIODIC_ENTRIES            128U
#define ELW_EQD_BASE(channel)           (0x3800U + 0x0400U * (channel))
#define ELW_EQD_STRIDE                  4U
#define ELW_EQD_ENTRIES                 256U
#define ELW_QUEUE_STATS_BASE            0x4000U
#define ELW_QUEUE_STATS_STRIDE          16U
#define ELW_QUEUE_STATS_ENTRIES         1024U
#define ELW_SERVICE_BASE                0x8000U
#define ELW_SERVICE_STRIDE              16U
#define ELW_SERVICE_ENTRIES             1024U
#define ELW_QUEUE_STATE_BASE            0xC000U
#define ELW_QUEUE_STATE_STRIDE          16U
#define ELW_QUEUE_STATE_ENTRIES         1024U

/* Profile entry, word 0 */
#define ELW_PROFILE_GUARD_SHIFT         0U
#define ELW_PROFILE_GUARD_MASK          0x000000FFU
#define ELW_PROFILE_PREAMBLE_SHIFT      8U
#define ELW_PROFILE_PREAMBLE_MASK       0x0000FF00U
#define ELW_PROFILE_DELIMITER_SHIFT     16U
#define ELW_PROFILE_DELIMITER_MASK      0x000F0000U

/* Profile entry, word 1 */
#define ELW_PROFILE_RX_RESET_SHIFT      0U
#define ELW_PROFILE_RX_RESET_MASK       0x000000FFU
#define ELW_PROFILE_AGC_RESET_SHIFT     8U
#define ELW_PROFILE_AGC_RESET_MASK      0x0000FF00U
#define ELW_PROFILE_CDR_LOCK_SHIFT      16U
#define ELW_PROFILE_CDR_LOCK_MASK       0x00FF0000U

/* ONU entry */
#define ELW_ONU_PROFILE_SHIFT           0U
#define ELW_ONU_PROFILE_MASK            0x00000003U
#define ELW_ONU_CHANNELS_SHIFT          2U
#define ELW_ONU_CHANNELS_MASK           0x0000000CU
#define ELW_ONU_ACTIVE_SHIFT            4U
#define ELW_ONU_ACTIVE_MASK             0x00000010U

/* Periodic entry, word 0 */
#define ELW_PERIODIC_LENGTH_SHIFT       0U
#define ELW_PERIODIC_LENGTH_MASK        0x0000FFFFU
#define ELW_PERIODIC_OFFSET_SHIFT       16U
#define ELW_PERIODIC_OFFSET_MASK        0xFFFF0000U

/* Periodic entry, word 1 */
#define ELW_PERIODIC_ONU_SHIFT          2U
#define ELW_PERIODIC_ONU_MASK           0x000003FCU
#define ELW_PERIODIC_PHASE_SHIFT        10U
#define ELW_PERIODIC_PHASE_MASK         0x0001FC00U
#define ELW_PERIODIC_PERIOD_LOG2_SHIFT  17U
#define ELW_PERIODIC_PERIOD_LOG2_MASK   0x000E0000U
#define ELW_PERIODIC_QUEUE_SHIFT        20U
#define ELW_PERIODIC_QUEUE_MASK         0x3FF00000U
#define ELW_PERIODIC_KIND_SHIFT         30U
#define ELW_PERIODIC_KIND_MASK          0xC0000000U
#define ELW_PERIODIC_UNUSED             0U
#define ELW_PERIODIC_FIXED              1U
#define ELW_PERIODIC_FRONTHAUL          2U

/* EqD entry, and the host EqD writes queued per channel */
#define ELW_EQD_MASK                    0x0003FFFFU
#define ELW_EQD_QUEUE_DEPTH             256U

/* Service entry, word 0 and word 1 */
#define ELW_SERVICE_MAX_RATE_SHIFT      0U
#define ELW_SERVICE_MAX_RATE_MASK       0x00FFFFFFU
#define ELW_SERVICE_ASSURED_RATE_SHIFT  0U
#define ELW_SERVICE_ASSURED_RATE_MASK   0x00FFFFFFU

/* Service entry, word 2 */
#define ELW_SERVICE_BURST_SIZE_SHIFT    0U
#define ELW_SERVICE_BURST_SIZE_MASK     0x0000FFFFU
#define ELW_SERVICE_FIXED_RATE_SHIFT    16U
#define ELW_SERVICE_FIXED_RATE_MASK     0xFFFF0000U

/* Service entry, word 3 */
#define ELW_SERVICE_WEIGHT_SHIFT        11U
#define ELW_SERVICE_WEIGHT_MASK         0x0007F800U
#define ELW_SERVICE_POLICY_SHIFT        19U
#define ELW_SERVICE_POLICY_MASK         0x00180000U
#define ELW_SERVICE_TIER_SHIFT          21U
#define ELW_SERVICE_TIER_MASK           0x00600000U
#define ELW_SERVICE_ONU_SHIFT           23U
#define ELW_SERVICE_ONU_MASK            0x7F800000U
#define ELW_SERVICE_VALID_SHIFT         31U
#define ELW_SERVICE_VALID_MASK          0x80000000U
#define ELW_TIER_NONE                   0U
#define ELW_TIER_NON_ASSURED            1U
#define ELW_TIER_BEST_EFFORT            2U
#define ELW_TIER_FRONTHAUL              3U
#define ELW_POLICY_CH0                  0U
#define ELW_POLICY_CH1                  1U
#define ELW_POLICY_BOTH_CH0             2U
#define ELW_POLICY_BOTH_CH1             3U

/* Report counter entries */
#define ELW_COUNTER_MALFORMED           0U
#define ELW_COUNTER_UNKNOWN_QUEUE       1U
#define ELW_COUNTER_STALE               2U
#define ELW_COUNTER_INFLIGHT_LOST       3U
#define ELW_COUNTER_REPORTS             4U
#define ELW_COUNTER_ARRIVALS            5U

/* AXI4-Lite responses */
#define ELW_RESP_OKAY                   0U
#define ELW_RESP_SLVERR                 2U
#define ELW_RESP_DECERR                 3U

#endif /* ELW_REGS_H */
