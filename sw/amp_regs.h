#ifndef AMP_REGS_H
#define AMP_REGS_H

/* IDENTIFICATION AND STATUS */
#define AMP_REG_ID                      0x0000u
#define AMP_REG_VERSION                 0x0004u
#define AMP_REG_CONFIG                  0x0008u
#define AMP_REG_STATUS                  0x0010u
#define AMP_REG_LIVE_ORDERS             0x0014u
#define AMP_REG_EGRESS_STATUS           0x0018u
#define AMP_REG_WHEEL_STATUS            0x001Cu
#define AMP_REG_WHEEL_HIGH_WATER        0x0020u

#define AMP_ID_VALUE                    0x414D5048u
#define AMP_VERSION_VALUE               0x00010000u
#define AMP_VERSION_MAJOR_SHIFT         16u
#define AMP_VERSION_MAJOR_MASK          0xFFFF0000u
#define AMP_VERSION_MINOR_SHIFT         0u
#define AMP_VERSION_MINOR_MASK          0x0000FFFFu

#define AMP_CONFIG_LANES_SHIFT          0u
#define AMP_CONFIG_LANES_MASK           0x000000FFu
#define AMP_CONFIG_INSTRUMENTS_SHIFT    8u
#define AMP_CONFIG_INSTRUMENTS_MASK     0x0000FF00u
#define AMP_CONFIG_ORDER_BITS_SHIFT     16u
#define AMP_CONFIG_ORDER_BITS_MASK      0x001F0000u

#define AMP_STATUS_INIT_DONE_SHIFT      0u
#define AMP_STATUS_INIT_DONE_MASK       0x00000001u
#define AMP_STATUS_BUCKET_SHIFT_SHIFT   8u
#define AMP_STATUS_BUCKET_SHIFT_MASK    0x00001F00u
#define AMP_STATUS_CAM_USED_SHIFT       16u
#define AMP_STATUS_CAM_USED_MASK        0x00FF0000u

#define AMP_LIVE_ORDERS_MASK            0x0000FFFFu

#define AMP_EGRESS_REPORT_LEVEL_SHIFT   0u
#define AMP_EGRESS_REPORT_LEVEL_MASK    0x0000000Fu
#define AMP_EGRESS_MD_LEVEL_SHIFT       8u
#define AMP_EGRESS_MD_LEVEL_MASK        0x00000F00u

#define AMP_WHEEL_COUNT_MASK            0x0000FFFFu

/* SEQUENCER SETTINGS */
#define AMP_REG_HOLD_WINDOW             0x0100u
#define AMP_REG_SKEW_BOUND              0x0104u
#define AMP_REG_LANE_TIMEOUT            0x0108u
#define AMP_REG_CANCEL_ON_DISCONNECT    0x010Cu
#define AMP_REG_LANE_ENABLE             0x0110u

#define AMP_HOLD_WINDOW_MIN             64u
#define AMP_HOLD_WINDOW_MAX             16384u
#define AMP_HOLD_WINDOW_RESET           64u
#define AMP_SKEW_BOUND_RESET            1000000u
#define AMP_LANE_TIMEOUT_RESET          4000u
#define AMP_LANE_MASK                   0x000000FFu

/* INSTRUMENT TABLE */
#define AMP_REG_INSTR_SELECT            0x0200u
#define AMP_REG_COMMIT_STATUS           0x0204u
#define AMP_REG_SHADOW(word)            (0x0220u + 4u * (word))
/* live entry of the selected instrument, packed like shadow words 0 to 7 */
#define AMP_REG_LIVE(word)              (0x0260u + 4u * (word))

#define AMP_SHADOW_TICK                 0u
#define AMP_SHADOW_LOT                  1u
#define AMP_SHADOW_BAND_LOW             2u
#define AMP_SHADOW_BAND_HIGH            3u
#define AMP_SHADOW_MAX_QTY              4u
#define AMP_SHADOW_REF_PRICE            5u
#define AMP_SHADOW_DWELL                6u
#define AMP_SHADOW_MODES                7u
#define AMP_SHADOW_STATE                8u /* live trading state, read only */

#define AMP_MODES_MRT_SHIFT             0u
#define AMP_MODES_MRT_MASK              0x00000003u
#define AMP_MODES_STP_SHIFT             4u
#define AMP_MODES_STP_MASK              0x00000030u

#define AMP_COMMIT_STATUS_CODE_SHIFT    0u
#define AMP_COMMIT_STATUS_CODE_MASK     0x000000FFu
#define AMP_COMMIT_STATUS_INSTR_SHIFT   8u
#define AMP_COMMIT_STATUS_INSTR_MASK    0x0000FF00u

/* ADMIN COMMAND QUEUE */
#define AMP_REG_ADMIN_COMMAND           0x0300u
#define AMP_REG_ADMIN_TARGET            0x0304u
#define AMP_REG_ADMIN_ARGUMENT          0x0308u
#define AMP_REG_ADMIN_DOORBELL          0x030Cu
#define AMP_REG_ADMIN_QUEUE             0x0310u

#define AMP_ADMIN_OP_SHIFT              0u
#define AMP_ADMIN_OP_MASK               0x0000000Fu
#define AMP_ADMIN_TAG_SHIFT             16u
#define AMP_ADMIN_TAG_MASK              0xFFFF0000u
#define AMP_ADMIN_INSTRUMENT_SHIFT      0u
#define AMP_ADMIN_INSTRUMENT_MASK       0x000000FFu
#define AMP_ADMIN_LANE_SHIFT            8u
#define AMP_ADMIN_LANE_MASK             0x00000700u
#define AMP_ADMIN_SESSION_SHIFT         16u
#define AMP_ADMIN_SESSION_MASK          0x03FF0000u
#define AMP_ADMIN_STATE_SHIFT           0u
#define AMP_ADMIN_STATE_MASK            0x00000003u
#define AMP_ADMIN_PURGE_SHIFT           4u
#define AMP_ADMIN_PURGE_MASK            0x00000010u
#define AMP_ADMIN_CANCEL_SHIFT          8u
#define AMP_ADMIN_CANCEL_MASK           0x00000100u
#define AMP_ADMIN_SHIFT_SHIFT           16u
#define AMP_ADMIN_SHIFT_MASK            0x001F0000u
#define AMP_ADMIN_QUEUE_LEVEL_SHIFT     0u
#define AMP_ADMIN_QUEUE_LEVEL_MASK      0x000000FFu
#define AMP_ADMIN_QUEUE_FULL_SHIFT      8u
#define AMP_ADMIN_QUEUE_FULL_MASK       0x00000100u
#define AMP_ADMIN_QUEUE_DEPTH           4u

#define AMP_ADMIN_NOP                   0u
#define AMP_ADMIN_STATE                 1u
#define AMP_ADMIN_COMMIT                2u
#define AMP_ADMIN_SESSION_UP            3u
#define AMP_ADMIN_SESSION_DOWN          4u
#define AMP_ADMIN_BUCKET_SHIFT          5u

/* LANE SESSION TABLE */
#define AMP_REG_SESSION_LANE            0x0400u
#define AMP_REG_SESSION_INDEX           0x0404u
#define AMP_REG_SESSION_DATA            0x0408u
#define AMP_REG_SESSION_DOORBELL        0x040Cu

#define AMP_SESSION_ACCOUNT_SHIFT       0u
#define AMP_SESSION_ACCOUNT_MASK        0x0000FFFFu
#define AMP_SESSION_ENABLE_SHIFT        16u
#define AMP_SESSION_ENABLE_MASK         0x00010000u

/* COUNTERS */
#define AMP_REG_COUNTER_CLEAR           0x0500u
/* a high word reads the value latched by the last read of its low word */
#define AMP_REG_EVENT_COUNT_LOW         0x0510u
#define AMP_REG_EVENT_COUNT_HIGH        0x0514u
#define AMP_REG_FILL_COUNT_LOW          0x0518u
#define AMP_REG_FILL_COUNT_HIGH         0x051Cu
#define AMP_REG_MASS_CANCEL_COUNT_LOW   0x0520u
#define AMP_REG_MASS_CANCEL_COUNT_HIGH  0x0524u
#define AMP_REG_DEFERRED_COUNT_LOW      0x0528u
#define AMP_REG_DEFERRED_COUNT_HIGH     0x052Cu
#define AMP_REG_FIRED_COUNT_LOW         0x0530u
#define AMP_REG_FIRED_COUNT_HIGH        0x0534u
#define AMP_REG_FIRE_LATE_COUNT_LOW     0x0538u
#define AMP_REG_FIRE_LATE_COUNT_HIGH    0x053Cu
#define AMP_REG_STP_CANCEL_COUNT_LOW    0x0540u
#define AMP_REG_STP_CANCEL_COUNT_HIGH   0x0544u
#define AMP_REG_UNCROSS_COUNT_LOW       0x0548u
#define AMP_REG_UNCROSS_COUNT_HIGH      0x054Cu
#define AMP_REG_RELOCATION_COUNT_LOW    0x0550u
#define AMP_REG_RELOCATION_COUNT_HIGH   0x0554u
#define AMP_REG_REJECT_COUNT(reason)    (0x0800u + 4u * (reason))
#define AMP_REJECT_COUNTERS             64u

#define AMP_DOORBELL_GO                 0x00000001u

/* LANE HEALTH */
#define AMP_REG_LANE_STATUS(lane)       (0x0600u + 0x10u * (lane))
#define AMP_REG_WATERMARK_LOW(lane)     (0x0604u + 0x10u * (lane))
#define AMP_REG_WATERMARK_HIGH(lane)    (0x0608u + 0x10u * (lane))
#define AMP_REG_ACCEPT_COUNT(lane)      (0x060Cu + 0x10u * (lane))
#define AMP_REG_LANE_TIMEOUT_COUNT(lane) (0x0700u + 0x8u * (lane))
#define AMP_REG_LANE_REJOIN_COUNT(lane)  (0x0704u + 0x8u * (lane))

#define AMP_LANE_STATUS_LIVE_SHIFT      0u
#define AMP_LANE_STATUS_LIVE_MASK       0x00000001u
#define AMP_LANE_STATUS_LEVEL_SHIFT     8u
#define AMP_LANE_STATUS_LEVEL_MASK      0x00007F00u

/* TRADING STATES AND MODES */
#define AMP_STATE_HALTED                0u
#define AMP_STATE_CONTINUOUS            1u
#define AMP_STATE_AUCTION               2u

#define AMP_MRT_OFF                     0u
#define AMP_MRT_REJECT                  1u
#define AMP_MRT_DEFER                   2u

#define AMP_STP_OFF                     0u
#define AMP_STP_RESTING                 1u
#define AMP_STP_AGGRESSOR               2u
#define AMP_STP_BOTH                    3u

/* REASON CODES */
#define AMP_RSN_NONE                    0u
#define AMP_RSN_TRUNCATED               1u
#define AMP_RSN_OVERLONG                2u
#define AMP_RSN_CRC                     3u
#define AMP_RSN_TYPE                    4u
#define AMP_RSN_RESERVED                5u
#define AMP_RSN_FIELD                   6u
#define AMP_RSN_SESSION                 7u
#define AMP_RSN_TS_REGRESSION           8u
#define AMP_RSN_TS_FUTURE               9u
#define AMP_RSN_LATE                    10u
#define AMP_RSN_SESSION_CLOSED          16u
#define AMP_RSN_STATE                   17u
#define AMP_RSN_QTY_ZERO                18u
#define AMP_RSN_QTY_MAX                 19u
#define AMP_RSN_PRICE_BAND              20u
#define AMP_RSN_TICK                    21u
#define AMP_RSN_LOT                     22u
#define AMP_RSN_DUPLICATE_ID            23u
#define AMP_RSN_UNKNOWN_ID              24u
#define AMP_RSN_MISMATCH                25u
#define AMP_RSN_CANCEL_PENDING          26u
#define AMP_RSN_MRT                     27u
#define AMP_RSN_WHEEL_FULL              28u
#define AMP_RSN_STORE_FULL              29u
#define AMP_RSN_DIRECTORY_FULL          30u
#define AMP_RSN_IOC_REMAINDER           48u
#define AMP_RSN_FOK_KILL                49u
#define AMP_RSN_MARKET_REMAIN           50u
#define AMP_RSN_STP                     51u
#define AMP_RSN_PURGE                   52u
#define AMP_RSN_DISCONNECT              53u
#define AMP_RSN_DEFERRED                54u
#define AMP_RSN_REPLACE_FILLED          55u
#define AMP_RSN_MASS_CANCEL             56u

/* COMMIT STATUS CODES */
#define AMP_CMT_OK                      0u
#define AMP_CMT_NOT_HALTED              1u
#define AMP_CMT_BOOK_NOT_EMPTY          2u
#define AMP_CMT_BAD_TICK                3u
#define AMP_CMT_BAD_LOT                 4u
#define AMP_CMT_BAD_BAND                5u
#define AMP_CMT_BAND_TOO_WIDE           6u
#define AMP_CMT_DWELL_TOO_LONG          7u
#define AMP_CMT_BAD_INSTRUMENT          8u
#define AMP_CMT_WHEEL_NOT_EMPTY         9u
#define AMP_CMT_BAD_SHIFT               10u
#define AMP_CMT_BAD_STATE               11u
#define AMP_CMT_BOOK_CROSSED            12u

#endif /* AMP_REGS_H */
