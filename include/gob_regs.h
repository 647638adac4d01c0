/* Gairdner-OBE register map */

#ifndef GOB_REGS_H
#define GOB_REGS_H

/* Identification */
#define GOB_ID                      0x0000u
#define GOB_VERSION                 0x0004u
#define GOB_ID_VALUE                0x474F4245u
#define GOB_VERSION_VALUE           0x00010000u
#define GOB_VERSION_MAJOR_SHIFT     16u
#define GOB_VERSION_MAJOR_MASK      0xFFFF0000u
#define GOB_VERSION_MINOR_SHIFT     0u
#define GOB_VERSION_MINOR_MASK      0x0000FFFFu

/* Scratch */
#define GOB_SCRATCH                 0x0008u
#define GOB_SCRATCH_RESET           0x00000000u

/* Control commands, write 1, read as 0 */
#define GOB_CTRL                    0x000Cu
#define GOB_CTRL_RESET              0x00000000u
#define GOB_CTRL_CNT_CLEAR_SHIFT    0u
#define GOB_CTRL_CNT_CLEAR_MASK     0x00000001u
#define GOB_CTRL_EXCQ_FLUSH_SHIFT   1u
#define GOB_CTRL_EXCQ_FLUSH_MASK    0x00000002u

/* Status */
#define GOB_STATUS                  0x0010u
#define GOB_STATUS_RESET            0x00000000u
#define GOB_STATUS_INIT_DONE_SHIFT  0u
#define GOB_STATUS_INIT_DONE_MASK   0x00000001u
#define GOB_STATUS_EXCQ_NONEMPTY_SHIFT 1u
#define GOB_STATUS_EXCQ_NONEMPTY_MASK  0x00000002u
#define GOB_STATUS_EXCQ_FULL_SHIFT  2u
#define GOB_STATUS_EXCQ_FULL_MASK   0x00000004u

/* Stash occupancy */
#define GOB_STASH_USED              0x0014u
#define GOB_STASH_USED_RESET        0x00000000u
#define GOB_STASH_USED_COUNT_SHIFT  0u
#define GOB_STASH_USED_COUNT_MASK   0x0000003Fu

/* Interrupt */
#define GOB_IRQ_STATUS              0x0020u
#define GOB_IRQ_STATUS_RESET        0x00000000u
#define GOB_IRQ_MASK                0x0024u
#define GOB_IRQ_MASK_RESET          0x00000000u
#define GOB_IRQ_EXCQ_SHIFT          0u
#define GOB_IRQ_EXCQ_MASK           0x00000001u

/* Build sizes */
#define GOB_BUILD_BOOKS             0x0030u
#define GOB_BUILD_WIN_TICKS         0x0034u
#define GOB_BUILD_LOCATES           0x0038u
#define GOB_BUILD_ORDERS            0x003Cu

/* Directory window */
#define GOB_DIR_SEL                 0x0040u
#define GOB_DIR_SEL_RESET           0x00000000u
#define GOB_DIR_SEL_LOCATE_SHIFT    0u
#define GOB_DIR_SEL_LOCATE_MASK     0x0000FFFFu
#define GOB_DIR_ENTRY               0x0044u
#define GOB_DIR_ENTRY_RESET         0x00000000u
#define GOB_DIR_ENTRY_BOOK_SHIFT    0u
#define GOB_DIR_ENTRY_BOOK_MASK     0x000001FFu
#define GOB_DIR_ENTRY_VALID_SHIFT   31u
#define GOB_DIR_ENTRY_VALID_MASK    0x80000000u

/* Book window */
#define GOB_BOOK_SEL                0x0050u
#define GOB_BOOK_SEL_RESET          0x00000000u
#define GOB_BOOK_SEL_BOOK_SHIFT     0u
#define GOB_BOOK_SEL_BOOK_MASK      0x000001FFu
#define GOB_BOOK_BASE               0x0054u
#define GOB_BOOK_BASE_RESET         0x00000000u
#define GOB_BOOK_STATE              0x0058u
#define GOB_BOOK_STATE_RESET        0x00000000u
#define GOB_BOOK_STATE_STATE_SHIFT  0u
#define GOB_BOOK_STATE_STATE_MASK   0x00000003u
#define GOB_BOOK_STATE_REBUILD_STALE_SHIFT 4u
#define GOB_BOOK_STATE_REBUILD_STALE_MASK  0x00000010u
#define GOB_BOOK_STATE_EPOCH_SHIFT  8u
#define GOB_BOOK_STATE_EPOCH_MASK   0x00000F00u
#define GOB_BOOK_CMD                0x005Cu
#define GOB_BOOK_CMD_MARK_STALE_SHIFT 0u
#define GOB_BOOK_CMD_MARK_STALE_MASK  0x00000001u

/* Per-book counters of the selected book, 32 bits, wrapping, cleared with CTRL.CNT_CLEAR */
#define GOB_BOOK_APPLIED            0x0060u
#define GOB_BOOK_APPLIED_RESET      0x00000000u
#define GOB_BOOK_REJECTED           0x0064u
#define GOB_BOOK_REJECTED_RESET     0x00000000u
#define GOB_BOOK_UPDATES            0x0068u
#define GOB_BOOK_UPDATES_RESET      0x00000000u

/* Stale causes of the selected book, sticky until CTRL.CNT_CLEAR */
#define GOB_BOOK_CAUSES             0x006Cu
#define GOB_BOOK_CAUSES_RESET       0x00000000u
#define GOB_BOOK_CAUSES_PRICE_RANGE_SHIFT    0u
#define GOB_BOOK_CAUSES_PRICE_RANGE_MASK     0x00000001u
#define GOB_BOOK_CAUSES_LEVEL_OVERFLOW_SHIFT 1u
#define GOB_BOOK_CAUSES_LEVEL_OVERFLOW_MASK  0x00000002u
#define GOB_BOOK_CAUSES_FAR_FULL_SHIFT       2u
#define GOB_BOOK_CAUSES_FAR_FULL_MASK        0x00000004u
#define GOB_BOOK_CAUSES_COMMAND_SHIFT        3u
#define GOB_BOOK_CAUSES_COMMAND_MASK         0x00000008u
#define GOB_BOOK_CAUSES_ENGINE_SHIFT         4u
#define GOB_BOOK_CAUSES_ENGINE_MASK          0x00000010u
#define GOB_BOOK_CAUSES_LOCATE_SHIFT         5u
#define GOB_BOOK_CAUSES_LOCATE_MASK          0x00000020u

/* Exception queue */
#define GOB_EXCQ_DEPTH              64u
#define GOB_EXCQ_COUNT              0x0080u
#define GOB_EXCQ_COUNT_RESET        0x00000000u
#define GOB_EXCQ_COUNT_SHIFT        0u
#define GOB_EXCQ_COUNT_MASK         0x0000007Fu
#define GOB_EXCQ_POP                0x0084u
#define GOB_EXCQ_POP_SHIFT          0u
#define GOB_EXCQ_POP_MASK           0x00000001u
#define GOB_EXCQ_REASON             0x0088u
#define GOB_EXCQ_REASON_SHIFT       0u
#define GOB_EXCQ_REASON_MASK        0x0000000Fu
#define GOB_EXCQ_LOCATE             0x008Cu
#define GOB_EXCQ_LOCATE_SHIFT       0u
#define GOB_EXCQ_LOCATE_MASK        0x0000FFFFu
#define GOB_EXCQ_BOOK               0x0090u
#define GOB_EXCQ_BOOK_SHIFT         0u
#define GOB_EXCQ_BOOK_MASK          0x000001FFu
#define GOB_EXCQ_ORDER_LO           0x0094u
#define GOB_EXCQ_ORDER_HI           0x0098u
#define GOB_EXCQ_SEQ                0x009Cu

/* Longest recentering seen, cycles from trigger to release, saturating, cleared with
   CTRL.CNT_CLEAR */
#define GOB_RC_SLIDE_MAX            0x00A0u
#define GOB_RC_SLIDE_MAX_RESET      0x00000000u
#define GOB_RC_JUMP_MAX             0x00A4u
#define GOB_RC_JUMP_MAX_RESET       0x00000000u
#define GOB_RC_MAX_CYCLES_SHIFT     0u
#define GOB_RC_MAX_CYCLES_MASK      0x0000FFFFu

/* Counters, 64 bits, read LO first to latch HI */
#define GOB_CNT_BASE                0x0100u
#define GOB_CNT_LO(index)           (GOB_CNT_BASE + 8u * (index))
#define GOB_CNT_HI(index)           (GOB_CNT_BASE + 8u * (index) + 4u)
#define GOB_CNT_RESET               0x00000000u

/* Counter indices */
#define GOB_CNT_ACC_OTHER           0u
#define GOB_CNT_ACC_ADD             1u
#define GOB_CNT_ACC_CANCEL          2u
#define GOB_CNT_ACC_EXECUTE         3u
#define GOB_CNT_ACC_DELETE          4u
#define GOB_CNT_ACC_REPLACE         5u
#define GOB_CNT_ACC_CLEAR           6u
#define GOB_CNT_ACC_LIVE            7u
#define GOB_CNT_UNTRACKED           8u
#define GOB_CNT_SEQ_GAP             9u
#define GOB_CNT_STALL_REPLACE       10u
#define GOB_CNT_STALL_ENGINE        11u
#define GOB_CNT_STALL_REPLAY        12u
#define GOB_CNT_STALL_PARK_FULL     13u
#define GOB_CNT_UPD_SENT            14u
#define GOB_CNT_UPD_DIRECT          15u
#define GOB_CNT_UPD_CONFLATED       16u
#define GOB_CNT_KICK                17u
#define GOB_CNT_EXCQ_DROP           18u
#define GOB_CNT_STALL_CLEAR_WAIT    19u
#define GOB_CNT_TRIG_WAIT           20u
#define GOB_CNT_PULL_LATE           21u
#define GOB_CNT_SLIDE_DONE          22u
#define GOB_CNT_JUMP_DONE           23u
#define GOB_CNT_FAR_FULL_ENGINE     24u
#define GOB_CNT_GLOBAL_LAST         GOB_CNT_FAR_FULL_ENGINE
#define GOB_CNT_EXC_BASE            32u
#define GOB_CNT_EXC(reason)         (GOB_CNT_EXC_BASE + (reason))

/* Accepted beats by event type, other types at index 0 */
#define GOB_CNT_ACC(type)           (((type) >= 1u && (type) <= 7u) ? (type) : GOB_CNT_ACC_OTHER)

/* Counter addresses */
#define GOB_CNT_ACC_OTHER_LO        GOB_CNT_LO(GOB_CNT_ACC_OTHER)
#define GOB_CNT_ACC_OTHER_HI        GOB_CNT_HI(GOB_CNT_ACC_OTHER)
#define GOB_CNT_ACC_ADD_LO          GOB_CNT_LO(GOB_CNT_ACC_ADD)
#define GOB_CNT_ACC_ADD_HI          GOB_CNT_HI(GOB_CNT_ACC_ADD)
#define GOB_CNT_ACC_CANCEL_LO       GOB_CNT_LO(GOB_CNT_ACC_CANCEL)
#define GOB_CNT_ACC_CANCEL_HI       GOB_CNT_HI(GOB_CNT_ACC_CANCEL)
#define GOB_CNT_ACC_EXECUTE_LO      GOB_CNT_LO(GOB_CNT_ACC_EXECUTE)
#define GOB_CNT_ACC_EXECUTE_HI      GOB_CNT_HI(GOB_CNT_ACC_EXECUTE)
#define GOB_CNT_ACC_DELETE_LO       GOB_CNT_LO(GOB_CNT_ACC_DELETE)
#define GOB_CNT_ACC_DELETE_HI       GOB_CNT_HI(GOB_CNT_ACC_DELETE)
#define GOB_CNT_ACC_REPLACE_LO      GOB_CNT_LO(GOB_CNT_ACC_REPLACE)
#define GOB_CNT_ACC_REPLACE_HI      GOB_CNT_HI(GOB_CNT_ACC_REPLACE)
#define GOB_CNT_ACC_CLEAR_LO        GOB_CNT_LO(GOB_CNT_ACC_CLEAR)
#define GOB_CNT_ACC_CLEAR_HI        GOB_CNT_HI(GOB_CNT_ACC_CLEAR)
#define GOB_CNT_ACC_LIVE_LO         GOB_CNT_LO(GOB_CNT_ACC_LIVE)
#define GOB_CNT_ACC_LIVE_HI         GOB_CNT_HI(GOB_CNT_ACC_LIVE)
#define GOB_CNT_UNTRACKED_LO        GOB_CNT_LO(GOB_CNT_UNTRACKED)
#define GOB_CNT_UNTRACKED_HI        GOB_CNT_HI(GOB_CNT_UNTRACKED)
#define GOB_CNT_SEQ_GAP_LO          GOB_CNT_LO(GOB_CNT_SEQ_GAP)
#define GOB_CNT_SEQ_GAP_HI          GOB_CNT_HI(GOB_CNT_SEQ_GAP)
#define GOB_CNT_STALL_REPLACE_LO    GOB_CNT_LO(GOB_CNT_STALL_REPLACE)
#define GOB_CNT_STALL_REPLACE_HI    GOB_CNT_HI(GOB_CNT_STALL_REPLACE)
#define GOB_CNT_STALL_ENGINE_LO     GOB_CNT_LO(GOB_CNT_STALL_ENGINE)
#define GOB_CNT_STALL_ENGINE_HI     GOB_CNT_HI(GOB_CNT_STALL_ENGINE)
#define GOB_CNT_STALL_REPLAY_LO     GOB_CNT_LO(GOB_CNT_STALL_REPLAY)
#define GOB_CNT_STALL_REPLAY_HI     GOB_CNT_HI(GOB_CNT_STALL_REPLAY)
#define GOB_CNT_STALL_PARK_FULL_LO  GOB_CNT_LO(GOB_CNT_STALL_PARK_FULL)
#define GOB_CNT_STALL_PARK_FULL_HI  GOB_CNT_HI(GOB_CNT_STALL_PARK_FULL)
#define GOB_CNT_UPD_SENT_LO         GOB_CNT_LO(GOB_CNT_UPD_SENT)
#define GOB_CNT_UPD_SENT_HI         GOB_CNT_HI(GOB_CNT_UPD_SENT)
#define GOB_CNT_UPD_DIRECT_LO       GOB_CNT_LO(GOB_CNT_UPD_DIRECT)
#define GOB_CNT_UPD_DIRECT_HI       GOB_CNT_HI(GOB_CNT_UPD_DIRECT)
#define GOB_CNT_UPD_CONFLATED_LO    GOB_CNT_LO(GOB_CNT_UPD_CONFLATED)
#define GOB_CNT_UPD_CONFLATED_HI    GOB_CNT_HI(GOB_CNT_UPD_CONFLATED)
#define GOB_CNT_KICK_LO             GOB_CNT_LO(GOB_CNT_KICK)
#define GOB_CNT_KICK_HI             GOB_CNT_HI(GOB_CNT_KICK)
#define GOB_CNT_EXCQ_DROP_LO        GOB_CNT_LO(GOB_CNT_EXCQ_DROP)
#define GOB_CNT_EXCQ_DROP_HI        GOB_CNT_HI(GOB_CNT_EXCQ_DROP)
#define GOB_CNT_STALL_CLEAR_WAIT_LO GOB_CNT_LO(GOB_CNT_STALL_CLEAR_WAIT)
#define GOB_CNT_STALL_CLEAR_WAIT_HI GOB_CNT_HI(GOB_CNT_STALL_CLEAR_WAIT)
#define GOB_CNT_TRIG_WAIT_LO        GOB_CNT_LO(GOB_CNT_TRIG_WAIT)
#define GOB_CNT_TRIG_WAIT_HI        GOB_CNT_HI(GOB_CNT_TRIG_WAIT)
#define GOB_CNT_PULL_LATE_LO        GOB_CNT_LO(GOB_CNT_PULL_LATE)
#define GOB_CNT_PULL_LATE_HI        GOB_CNT_HI(GOB_CNT_PULL_LATE)
#define GOB_CNT_SLIDE_DONE_LO       GOB_CNT_LO(GOB_CNT_SLIDE_DONE)
#define GOB_CNT_SLIDE_DONE_HI       GOB_CNT_HI(GOB_CNT_SLIDE_DONE)
#define GOB_CNT_JUMP_DONE_LO        GOB_CNT_LO(GOB_CNT_JUMP_DONE)
#define GOB_CNT_JUMP_DONE_HI        GOB_CNT_HI(GOB_CNT_JUMP_DONE)
#define GOB_CNT_FAR_FULL_ENGINE_LO  GOB_CNT_LO(GOB_CNT_FAR_FULL_ENGINE)
#define GOB_CNT_FAR_FULL_ENGINE_HI  GOB_CNT_HI(GOB_CNT_FAR_FULL_ENGINE)
#define GOB_CNT_EXC_UNKNOWN_ID_LO   GOB_CNT_LO(GOB_CNT_EXC(GOB_EXC_UNKNOWN_ID))
#define GOB_CNT_EXC_UNKNOWN_ID_HI   GOB_CNT_HI(GOB_CNT_EXC(GOB_EXC_UNKNOWN_ID))
#define GOB_CNT_EXC_DUPLICATE_ADD_LO GOB_CNT_LO(GOB_CNT_EXC(GOB_EXC_DUPLICATE_ADD))
#define GOB_CNT_EXC_DUPLICATE_ADD_HI GOB_CNT_HI(GOB_CNT_EXC(GOB_EXC_DUPLICATE_ADD))
#define GOB_CNT_EXC_TABLE_FULL_LO   GOB_CNT_LO(GOB_CNT_EXC(GOB_EXC_TABLE_FULL))
#define GOB_CNT_EXC_TABLE_FULL_HI   GOB_CNT_HI(GOB_CNT_EXC(GOB_EXC_TABLE_FULL))
#define GOB_CNT_EXC_PRICE_RANGE_LO  GOB_CNT_LO(GOB_CNT_EXC(GOB_EXC_PRICE_RANGE))
#define GOB_CNT_EXC_PRICE_RANGE_HI  GOB_CNT_HI(GOB_CNT_EXC(GOB_EXC_PRICE_RANGE))
#define GOB_CNT_EXC_BAD_TYPE_LO     GOB_CNT_LO(GOB_CNT_EXC(GOB_EXC_BAD_TYPE))
#define GOB_CNT_EXC_BAD_TYPE_HI     GOB_CNT_HI(GOB_CNT_EXC(GOB_EXC_BAD_TYPE))
#define GOB_CNT_EXC_QTY_MISMATCH_LO GOB_CNT_LO(GOB_CNT_EXC(GOB_EXC_QTY_MISMATCH))
#define GOB_CNT_EXC_QTY_MISMATCH_HI GOB_CNT_HI(GOB_CNT_EXC(GOB_EXC_QTY_MISMATCH))
#define GOB_CNT_EXC_LEVEL_OVERFLOW_LO GOB_CNT_LO(GOB_CNT_EXC(GOB_EXC_LEVEL_OVERFLOW))
#define GOB_CNT_EXC_LEVEL_OVERFLOW_HI GOB_CNT_HI(GOB_CNT_EXC(GOB_EXC_LEVEL_OVERFLOW))
#define GOB_CNT_EXC_FAR_FULL_LO     GOB_CNT_LO(GOB_CNT_EXC(GOB_EXC_FAR_FULL))
#define GOB_CNT_EXC_FAR_FULL_HI     GOB_CNT_HI(GOB_CNT_EXC(GOB_EXC_FAR_FULL))

/* Event types */
#define GOB_EV_ADD                  1u
#define GOB_EV_CANCEL               2u
#define GOB_EV_EXECUTE              3u
#define GOB_EV_DELETE               4u
#define GOB_EV_REPLACE              5u
#define GOB_EV_CLEAR                6u
#define GOB_EV_LIVE                 7u

/* Sides */
#define GOB_SIDE_BID                0u
#define GOB_SIDE_ASK                1u

/* Exception reasons */
#define GOB_EXC_NONE                0u
#define GOB_EXC_UNKNOWN_ID          1u
#define GOB_EXC_DUPLICATE_ADD       2u
#define GOB_EXC_TABLE_FULL          3u
#define GOB_EXC_PRICE_RANGE         4u
#define GOB_EXC_BAD_TYPE            5u
#define GOB_EXC_QTY_MISMATCH        6u
#define GOB_EXC_LEVEL_OVERFLOW      7u
#define GOB_EXC_FAR_FULL            8u

/* Book states */
#define GOB_ST_LIVE                 0u
#define GOB_ST_BUILDING             1u
#define GOB_ST_STALE                2u

/* Bus responses */
#define GOB_RESP_OKAY               0u
#define GOB_RESP_SLVERR             2u

#endif /* GOB_REGS_H */
