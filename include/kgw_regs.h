/* Khondalite-GW register map */

#ifndef KGW_REGS_H
#define KGW_REGS_H

/* Register windows: paddr[15:12] selects the window, offsets are bytes */
#define KGW_WINDOW_SIZE              0x1000u
#define KGW_WINDOW_GLOBAL            0x0000u
#define KGW_WINDOW_TIME_BASE         0x1000u
#define KGW_WINDOW_CAN_INGRESS       0x2000u
#define KGW_WINDOW_BUF_MGR           0x3000u
#define KGW_WINDOW_PACKER            0x4000u
#define KGW_WINDOW_FRER              0x5000u
#define KGW_WINDOW_EGRESS_SCHED_A    0x6000u
#define KGW_WINDOW_EGRESS_SCHED_B    0x7000u
#define KGW_WINDOW_ETH_INGRESS_A     0x8000u
#define KGW_WINDOW_ETH_INGRESS_B     0x9000u
#define KGW_WINDOW_UNPACKER          0xA000u
#define KGW_WINDOW_CAN_EGRESS        0xB000u
#define KGW_WINDOW_STATS             0xC000u
#define KGW_WINDOW_HOST_PORT         0xD000u

/* Global registers */
#define KGW_ID                       (KGW_WINDOW_GLOBAL + 0x000u)
#define KGW_VERSION                  (KGW_WINDOW_GLOBAL + 0x004u)
#define KGW_STATUS                   (KGW_WINDOW_GLOBAL + 0x008u)
#define KGW_CONTROL                  (KGW_WINDOW_GLOBAL + 0x00Cu)
#define KGW_SCRATCH                  (KGW_WINDOW_GLOBAL + 0x010u)
#define KGW_IRQ_STATUS               (KGW_WINDOW_GLOBAL + 0x020u)
#define KGW_IRQ_ENABLE               (KGW_WINDOW_GLOBAL + 0x024u)
#define KGW_TABLE_SELECT             (KGW_WINDOW_GLOBAL + 0x040u)
#define KGW_TABLE_INDEX              (KGW_WINDOW_GLOBAL + 0x044u)
#define KGW_TABLE_DATA(n)            (KGW_WINDOW_GLOBAL + 0x048u + 4u * (n))
#define KGW_TABLE_COMMAND            (KGW_WINDOW_GLOBAL + 0x058u)
#define KGW_TABLE_STATUS             (KGW_WINDOW_GLOBAL + 0x05Cu)
#define KGW_COMMIT                   (KGW_WINDOW_GLOBAL + 0x060u)
#define KGW_COMMIT_STATUS            (KGW_WINDOW_GLOBAL + 0x064u)
#define KGW_COMMIT_PAUSE             (KGW_WINDOW_GLOBAL + 0x068u)

#define KGW_ID_VALUE                 0x4B475700u
#define KGW_VERSION_VALUE            0x00010000u

#define KGW_STATUS_INIT_DONE         (1u << 0)
#define KGW_STATUS_COMMIT_BUSY       (1u << 1)

#define KGW_CONTROL_STAGE_CLEAR      (1u << 0)

/* Interrupt status and enable bits */
#define KGW_IRQ_TIME_STEP            (1u << 0)
#define KGW_IRQ_CAN_POLICED          (1u << 1)
#define KGW_IRQ_BUFFER_REFUSED       (1u << 2)
#define KGW_IRQ_RECORD_EXPIRED       (1u << 3)
#define KGW_IRQ_FRER_TIMEOUT         (1u << 4)
#define KGW_IRQ_FRER_ROGUE           (1u << 5)
#define KGW_IRQ_METER_RED            (1u << 6)
#define KGW_IRQ_HOST_FRAME_DROP      (1u << 7)
#define KGW_IRQ_OVERSIZE             (1u << 8)
#define KGW_IRQ_CONTAINER_DISCARD    (1u << 9)
#define KGW_IRQ_CAN_LATE             (1u << 10)
#define KGW_IRQ_CAN_STALE_STATUS     (1u << 11)
#define KGW_IRQ_CAN_QUEUE_FULL       (1u << 12)
#define KGW_IRQ_TIMESTAMP_REPORT     (1u << 13)
#define KGW_IRQ_TIMESTAMP_LOST       (1u << 14)
#define KGW_IRQ_HOST_IN_DROP         (1u << 15)
#define KGW_IRQ_COMMIT_DONE          (1u << 16)
#define KGW_IRQ_COMMIT_ERROR         (1u << 17)
#define KGW_IRQ_STAGE_OVERFLOW       (1u << 18)
#define KGW_IRQ_ALL                  0x0007FFFFu

#define KGW_TABLE_CMD_READ           1u
#define KGW_TABLE_CMD_STAGE          2u
#define KGW_TABLE_CMD_DIRECT         3u

#define KGW_TABLE_STATUS_BUSY        (1u << 0)
#define KGW_TABLE_STATUS_ERROR       (1u << 1)
#define KGW_TABLE_STATUS_STAGED(v)   (((v) >> 8) & 0x1Fu)

#define KGW_COMMIT_START             (1u << 0)
#define KGW_COMMIT_STATUS_BUSY       (1u << 0)
#define KGW_COMMIT_STATUS_DONE       (1u << 1)
#define KGW_COMMIT_STATUS_ERROR      (1u << 2)
#define KGW_COMMIT_STATUS_REFUSED(v) (((v) >> 8) & 0x1Fu)

#define KGW_STAGE_DEPTH              16u

/* Table ids for KGW_TABLE_SELECT */
#define KGW_TABLE_CAN_EXACT          0u
#define KGW_TABLE_CAN_MASKED         1u
#define KGW_TABLE_CAN_POLICER        2u
#define KGW_TABLE_CAN_DEFAULT        3u
#define KGW_TABLE_ACCOUNT            4u
#define KGW_TABLE_PACKER_STREAM      5u
#define KGW_TABLE_CALENDAR_A         6u
#define KGW_TABLE_CALENDAR_B         7u
#define KGW_TABLE_FRER_STREAM        8u
#define KGW_TABLE_STREAM_ID_A        9u
#define KGW_TABLE_STREAM_ID_B        10u
#define KGW_TABLE_STREAM_FILTER_A    11u
#define KGW_TABLE_STREAM_FILTER_B    12u
#define KGW_TABLE_METER_A            13u
#define KGW_TABLE_METER_B            14u
#define KGW_TABLE_RX_MAP             15u
#define KGW_TABLE_GATE_LIST_A        16u
#define KGW_TABLE_GATE_LIST_B        17u
#define KGW_TABLE_TC_CONFIG_A        18u
#define KGW_TABLE_TC_CONFIG_B        19u

/* Time base registers */
#define KGW_TIME_NANOS               (KGW_WINDOW_TIME_BASE + 0x000u)
#define KGW_TIME_SECONDS_LOW         (KGW_WINDOW_TIME_BASE + 0x004u)
#define KGW_TIME_SECONDS_HIGH        (KGW_WINDOW_TIME_BASE + 0x008u)
#define KGW_TIME_FRACTION            (KGW_WINDOW_TIME_BASE + 0x00Cu)
#define KGW_TIME_LINEAR_LOW          (KGW_WINDOW_TIME_BASE + 0x010u)
#define KGW_TIME_LINEAR_HIGH         (KGW_WINDOW_TIME_BASE + 0x014u)
#define KGW_TIME_MONOTONIC           (KGW_WINDOW_TIME_BASE + 0x018u)
#define KGW_INCREMENT_NS             (KGW_WINDOW_TIME_BASE + 0x020u)
#define KGW_INCREMENT_FRACTION       (KGW_WINDOW_TIME_BASE + 0x024u)
#define KGW_SET_SECONDS_LOW          (KGW_WINDOW_TIME_BASE + 0x030u)
#define KGW_SET_SECONDS_HIGH         (KGW_WINDOW_TIME_BASE + 0x034u)
#define KGW_SET_NANOS                (KGW_WINDOW_TIME_BASE + 0x038u)
#define KGW_STEP_TARGET_LOW          (KGW_WINDOW_TIME_BASE + 0x040u)
#define KGW_STEP_TARGET_HIGH         (KGW_WINDOW_TIME_BASE + 0x044u)
#define KGW_STEP_SECONDS             (KGW_WINDOW_TIME_BASE + 0x048u)
#define KGW_STEP_NANOS               (KGW_WINDOW_TIME_BASE + 0x04Cu)
#define KGW_STEP_OFFSET_LOW          (KGW_WINDOW_TIME_BASE + 0x050u)
#define KGW_STEP_OFFSET_HIGH         (KGW_WINDOW_TIME_BASE + 0x054u)
#define KGW_TIME_COMMAND             (KGW_WINDOW_TIME_BASE + 0x060u)
#define KGW_TIME_STATUS              (KGW_WINDOW_TIME_BASE + 0x064u)
#define KGW_PULSE_START_LOW          (KGW_WINDOW_TIME_BASE + 0x080u)
#define KGW_PULSE_START_HIGH         (KGW_WINDOW_TIME_BASE + 0x084u)
#define KGW_PULSE_PERIOD             (KGW_WINDOW_TIME_BASE + 0x088u)
#define KGW_PULSE_WIDTH              (KGW_WINDOW_TIME_BASE + 0x08Cu)
#define KGW_PULSE_CONTROL            (KGW_WINDOW_TIME_BASE + 0x090u)

#define KGW_INCREMENT_NS_RESET       3u
#define KGW_STEP_NANOS_BACKWARD      (1u << 31)

#define KGW_TIME_CMD_SET             1u
#define KGW_TIME_CMD_ARM             2u
#define KGW_TIME_CMD_CANCEL          4u

#define KGW_TIME_STATUS_SET_BUSY     (1u << 0)
#define KGW_TIME_STATUS_STEP_ARMING  (1u << 1)
#define KGW_TIME_STATUS_STEP_ARMED   (1u << 2)
#define KGW_TIME_STATUS_STEP_APPLIED (1u << 3)

#define KGW_PULSE_ENABLE             (1u << 0)

/* Statistics registers */
#define KGW_COUNTER_SELECT           (KGW_WINDOW_STATS + 0x000u)
#define KGW_COUNTER_READ             (KGW_WINDOW_STATS + 0x004u)
#define KGW_COUNTER_READ_CLEAR       (KGW_WINDOW_STATS + 0x008u)
#define KGW_UNMAPPED_EVENTS          (KGW_WINDOW_STATS + 0x00Cu)

#define KGW_COUNTER_SELECTION(set, index, counter) \
  ((((set) & 0x3u) << 14) | (((index) & 0xFFu) << 6) | ((counter) & 0x3Fu))

/* Counter sets */
#define KGW_STAT_SET_STREAM          0u
#define KGW_STAT_SET_CHANNEL         1u
#define KGW_STAT_SET_PORT            2u

/* Counter ids that the stream set keeps; a read of another id there is refused */
#define KGW_STAT_STREAM_KEEPS(counter) \
  ((((counter) >= 3u) && ((counter) <= 7u)) || (((counter) >= 9u) && ((counter) <= 19u)) || \
   ((counter) == 22u) || (((counter) >= 32u) && ((counter) <= 47u)))

/* Drop reasons, each the id of its counter */
#define KGW_DROP_NONE                0u
#define KGW_DROP_NO_RULE             1u
#define KGW_DROP_MALFORMED           2u
#define KGW_DROP_POLICED             3u
#define KGW_DROP_NO_BUFFER           4u
#define KGW_DROP_CONGESTED           5u
#define KGW_DROP_EXPIRED             6u
#define KGW_DROP_TX_QUEUE_FULL       7u
#define KGW_DROP_MAC_ERROR           8u
#define KGW_DROP_LENGTH              9u
#define KGW_DROP_FILTERED            10u
#define KGW_DROP_GATE_CLOSED         11u
#define KGW_DROP_METER_RED           12u
#define KGW_DROP_FRER_DISCARD        13u
#define KGW_DROP_BAD_VERSION         14u
#define KGW_DROP_BAD_LENGTH          15u
#define KGW_DROP_BAD_COUNT           16u
#define KGW_DROP_BAD_DLC             17u
#define KGW_DROP_TRUNCATED           18u
#define KGW_DROP_OVERSIZE            19u
#define KGW_DROP_NO_HOST             20u
#define KGW_DROP_LATE                21u
#define KGW_DROP_LAUNCH_RANGE        22u
#define KGW_DROP_TIME_STEP           23u

/* Event counters */
#define KGW_STAT_FRAMES_IN           32u
#define KGW_STAT_FRAMES_OUT          33u
#define KGW_STAT_FRER_PASSED         34u
#define KGW_STAT_FRER_DISCARDED      35u
#define KGW_STAT_FRER_OUT_OF_ORDER   36u
#define KGW_STAT_FRER_ROGUE          37u
#define KGW_STAT_FRER_LOST           38u
#define KGW_STAT_FRER_RESETS         39u
#define KGW_STAT_FRER_TAGLESS        40u
#define KGW_STAT_METER_YELLOW        41u
#define KGW_STAT_LATE                42u
#define KGW_STAT_STALE_STATUS        43u
#define KGW_STAT_ABORTS              44u
#define KGW_STAT_CONTAINERS          45u
#define KGW_STAT_EMPTY_CONTAINERS    46u
#define KGW_STAT_BACKLOG             47u

#endif /* KGW_REGS_H */
