/* cps_engine software interface: registers, doorbells, commands and host-memory layouts */
#ifndef CPS_REGS_H
#define CPS_REGS_H

#include <stdint.h>

#ifdef __cplusplus
#define CPS_STATIC_ASSERT(cond, msg) static_assert(cond, msg)
extern "C" {
#else
#define CPS_STATIC_ASSERT(cond, msg) _Static_assert(cond, msg)
#endif

/* Register offsets on the AXI4-Lite port (32-bit registers) */
#define CPS_REG_ID                  0x0000u
#define CPS_REG_CTRL                0x0004u
#define CPS_REG_STATUS              0x0008u
#define CPS_REG_PORT_LID            0x0010u
#define CPS_REG_QP_LIMIT            0x0014u
#define CPS_REG_TIMER_TICK          0x0018u
#define CPS_REG_RECOVERY_LEAD       0x001cu
/* Deferred request ring: 2^n entries of CPS_DEFER_READ_ENTRY_BYTES */
#define CPS_REG_DEFER_READ_LOG_SIZE 0x0024u
#define CPS_REG_QPC_BASE_LO         0x0040u
#define CPS_REG_QPC_BASE_HI         0x0044u
#define CPS_REG_CQC_BASE_LO         0x0048u
#define CPS_REG_CQC_BASE_HI         0x004cu
#define CPS_REG_SRQC_BASE_LO        0x0050u
#define CPS_REG_SRQC_BASE_HI        0x0054u
#define CPS_REG_AH_BASE_LO          0x0058u
#define CPS_REG_AH_BASE_HI          0x005cu
#define CPS_REG_KEY_BASE_LO         0x0060u
#define CPS_REG_KEY_BASE_HI         0x0064u
#define CPS_REG_RESP_RING_BASE_LO   0x0068u
#define CPS_REG_RESP_RING_BASE_HI   0x006cu
#define CPS_REG_DEFER_SEND_BASE_LO  0x0070u
#define CPS_REG_DEFER_SEND_BASE_HI  0x0074u
#define CPS_DEFER_READ_ENTRY_BYTES  128u
#define CPS_REG_DEFER_READ_BASE_LO  0x0078u
#define CPS_REG_DEFER_READ_BASE_HI  0x007cu
#define CPS_REG_EQ_BASE_LO          0x0080u
#define CPS_REG_EQ_BASE_HI          0x0084u
#define CPS_REG_EQ_CTRL             0x0088u
#define CPS_REG_EQ_CI               0x008cu
#define CPS_REG_MSI_ADDR_LO         0x0090u
#define CPS_REG_MSI_ADDR_HI         0x0094u
#define CPS_REG_MSI_DATA            0x0098u
/* Event queue n has the seven registers above at n * CPS_REG_EQ_STRIDE further on */
#define CPS_REG_EQ_STRIDE           0x0020u
#define CPS_NUM_EQS                 4u
#define CPS_REG_EQ(reg, n)          ((reg) + CPS_REG_EQ_STRIDE * (n))
#define CPS_REG_GID(i, w)           (0x0100u + 16u * (i) + 4u * (w)) /* w = 0 is bits 127:96 */
#define CPS_REG_PKEY(i)             (0x0200u + 4u * (i))
#define CPS_REG_SQ_DOORBELL         0x0400u
#define CPS_REG_RQ_DOORBELL         0x0404u
#define CPS_REG_SRQ_DOORBELL        0x0408u
#define CPS_REG_CQ_DOORBELL         0x040cu
#define CPS_REG_CQ_ARM              0x0410u
#define CPS_REG_SRQ_ARM             0x0414u
#define CPS_REG_CMD_OPCODE          0x0500u
#define CPS_REG_CMD_OBJECT          0x0504u
#define CPS_REG_CMD_PARAM_LO        0x0508u
#define CPS_REG_CMD_PARAM_HI        0x050cu
#define CPS_REG_CMD_STATUS          0x0510u
#define CPS_REG_CMD_RESULT          0x0514u
#define CPS_REG_COUNTER(i)          (0x0800u + 4u * (i))

#define CPS_ENGINE_ID               0x43500100u
#define CPS_GID_ENTRIES             16u
#define CPS_PKEY_ENTRIES            16u

/* CTRL and STATUS */
#define CPS_CTRL_ENABLE             (1u << 0)
#define CPS_STATUS_CMD_BUSY         (1u << 0)
#define CPS_STATUS_DB_PENDING       (1u << 1)
#define CPS_STATUS_DEFER_PENDING    (1u << 2)
#define CPS_STATUS_SEQ_BUSY         (1u << 3)
#define CPS_STATUS_RING_WRITES      (1u << 4)

/* PORT_LID */
#define CPS_PORT_LID(lid, lmc)      (((uint32_t)(lmc) & 0x7u) << 16 | ((uint32_t)(lid) & 0xffffu))

/* Doorbell words */
#define CPS_DB_SQ(qpn, pi)          ((uint32_t)((pi) & 0xffffu) << 16 | ((qpn) & 0xffffu))
#define CPS_DB_RQ(qpn, pi)          ((uint32_t)((pi) & 0xffffu) << 16 | ((qpn) & 0xffffu))
#define CPS_DB_SRQ(srqn, pi)        ((uint32_t)((pi) & 0xffffu) << 16 | ((srqn) & 0xffffu))
#define CPS_DB_CQ(cqn, ci)          ((uint32_t)((ci) & 0xffffu) << 16 | ((cqn) & 0xffffu))
#define CPS_DB_CQ_ARM(cqn, type)    ((uint32_t)((type) & 0x3u) << 16 | ((cqn) & 0xffffu))
#define CPS_DB_SRQ_ARM(srqn, limit) ((uint32_t)((limit) & 0xffffu) << 16 | ((srqn) & 0xffffu))

#define CPS_CQ_ARM_NONE             0u
#define CPS_CQ_ARM_ANY              1u
#define CPS_CQ_ARM_SOLICITED        2u

/* EQ_CTRL */
#define CPS_EQ_CTRL(log_size, eq_en, msi_en) \
    ((uint32_t)((log_size) & 0xfu) | (uint32_t)((eq_en) & 1u) << 8 | (uint32_t)((msi_en) & 1u) << 9)
#define CPS_EQ_CTRL_EQ_EN           (1u << 8)
#define CPS_EQ_CTRL_MSI_EN          (1u << 9)
#define CPS_EQ_CTRL_EQ_ERR          (1u << 10)
#define CPS_EQ_CTRL_MSI_ERR         (1u << 11)

/* Event types, and the causes that a QP_FATAL or CQ_ERROR event carries */
enum cps_event_type {
    CPS_EV_COMPLETION            = 0x00,
    CPS_EV_CQ_ERROR              = 0x01,
    CPS_EV_QP_FATAL              = 0x02,
    CPS_EV_SQ_DRAINED            = 0x03,
    CPS_EV_SRQ_LIMIT             = 0x04,
    CPS_EV_LAST_WQE_REACHED      = 0x05,
    CPS_EV_DEFER_RING_ERROR      = 0x06,
    CPS_EV_DEFER_READ_RING_ERROR = 0x07
};

enum cps_fatal_cause {
    CPS_FATAL_REMOTE_NAK     = 1,
    CPS_FATAL_RETRY_EXC      = 2,
    CPS_FATAL_RNR_RETRY_EXC  = 3,
    CPS_FATAL_RESP_ACCESS    = 4,
    CPS_FATAL_RESP_INVALID   = 5,
    CPS_FATAL_CQ_OVERFLOW    = 6,
    CPS_FATAL_LOCAL_OP       = 7,
    CPS_FATAL_LOCAL_PROT     = 8,
    CPS_FATAL_LOCAL_LEN      = 9,
    CPS_FATAL_HOST_BUS       = 10
};

/* Commands */
enum cps_cmd_opcode {
    CPS_CMD_NOP         = 0x00,
    CPS_CMD_CREATE_QP   = 0x01,
    CPS_CMD_MODIFY_QP   = 0x02,
    CPS_CMD_DESTROY_QP  = 0x03,
    CPS_CMD_CREATE_CQ   = 0x04,
    CPS_CMD_DESTROY_CQ  = 0x05,
    CPS_CMD_CREATE_SRQ  = 0x06,
    CPS_CMD_DESTROY_SRQ = 0x07,
    CPS_CMD_CREATE_AH   = 0x08,
    CPS_CMD_DESTROY_AH  = 0x09,
    CPS_CMD_DEREG_MR    = 0x0a,
    CPS_CMD_QUERY_QP    = 0x0b,
    CPS_CMD_REQUEUE_QP  = 0x0c
};

enum cps_cmd_status {
    CPS_CMD_ST_IDLE       = 0x00,
    CPS_CMD_ST_BUSY       = 0x01,
    CPS_CMD_ST_OK         = 0x02,
    CPS_CMD_ST_BAD_OPCODE = 0x10,
    CPS_CMD_ST_BAD_OBJECT = 0x11,
    CPS_CMD_ST_BAD_STATE  = 0x12,
    CPS_CMD_ST_BAD_PARAM  = 0x13,
    CPS_CMD_ST_HOST_ERROR = 0x14
};

/* Parameter block alignment: QP commands 128 B, CQ and SRQ commands 32 B */
#define CPS_QP_PARAM_ALIGN          128u
#define CPS_OBJ_PARAM_ALIGN         32u

/* ModifyQp mask bits (bit n is bit n % 8 of mask byte n / 8) */
enum cps_modify_mask {
    CPS_MOD_STATE         = 0,
    CPS_MOD_SVC           = 1,
    CPS_MOD_MTU           = 2,
    CPS_MOD_PKEY_INDEX    = 3,
    CPS_MOD_REMOTE_QPN    = 4,
    CPS_MOD_AHN           = 5,
    CPS_MOD_PD            = 6,
    CPS_MOD_RQ_RING       = 7,  /* rq_base, rq_log_size, use_srq, srqn */
    CPS_MOD_RQ_INDEX      = 8,  /* rq_pi, rq_ci */
    CPS_MOD_CQS           = 9,  /* recv_cqn, send_cqn */
    CPS_MOD_SIG_ALL       = 10,
    CPS_MOD_MIN_RNR_TIMER = 11,
    CPS_MOD_SQ_RING       = 12, /* sq_base, sq_log_size */
    CPS_MOD_SQ_INDEX      = 13, /* sq_pi, sq_ci, send_idx, send_offset */
    CPS_MOD_SQ_PSN        = 14, /* next_psn; una_psn takes the same value */
    CPS_MOD_MAX_RD_ATOMIC = 15,
    CPS_MOD_RETRY         = 16, /* retry_init; retry_left takes the same value */
    CPS_MOD_RNR_RETRY     = 17, /* rnr_retry_init; rnr_retry_left takes the same value */
    CPS_MOD_TIMEOUT       = 18,
    CPS_MOD_RQ_PSN        = 19, /* epsn */
    CPS_MOD_MSN           = 20,
    CPS_MOD_QKEY          = 21,
    CPS_MOD_RESP_DEPTH    = 22
};

/* QP states, services and MTU codes */
enum cps_qp_state {
    CPS_QPS_RESET = 0,
    CPS_QPS_INIT  = 1,
    CPS_QPS_RTR   = 2,
    CPS_QPS_RTS   = 3,
    CPS_QPS_SQD   = 4,
    CPS_QPS_SQE   = 5,
    CPS_QPS_ERR   = 6
};

enum cps_svc {
    CPS_SVC_RC = 0,
    CPS_SVC_UC = 1,
    CPS_SVC_UD = 2
};

enum cps_mtu {
    CPS_MTU_256  = 1,
    CPS_MTU_512  = 2,
    CPS_MTU_1024 = 3,
    CPS_MTU_2048 = 4,
    CPS_MTU_4096 = 5
};

/* Send WQE opcodes */
enum cps_wqe_op {
    CPS_WQE_SEND      = 0,
    CPS_WQE_SEND_IMM  = 1,
    CPS_WQE_SEND_INV  = 2,
    CPS_WQE_WRITE     = 3,
    CPS_WQE_WRITE_IMM = 4,
    CPS_WQE_READ      = 5,
    CPS_WQE_CMP_SWAP  = 6,
    CPS_WQE_FETCH_ADD = 7,
    CPS_WQE_LOCAL_INV = 8
};

/* CQE opcodes and status (status values follow ibverbs) */
enum cps_cqe_op {
    CPS_CQE_SEND           = 0x00,
    CPS_CQE_WRITE          = 0x01,
    CPS_CQE_READ           = 0x02,
    CPS_CQE_CMP_SWAP       = 0x03,
    CPS_CQE_FETCH_ADD      = 0x04,
    CPS_CQE_LOCAL_INV      = 0x05,
    CPS_CQE_RECV           = 0x80,
    CPS_CQE_RECV_WRITE_IMM = 0x81
};

enum cps_cqe_status {
    CPS_WC_SUCCESS          = 0,
    CPS_WC_LOC_LEN_ERR      = 1,
    CPS_WC_LOC_QP_OP_ERR    = 2,
    CPS_WC_LOC_PROT_ERR     = 4,
    CPS_WC_WR_FLUSH_ERR     = 5,
    CPS_WC_BAD_RESP_ERR     = 7,
    CPS_WC_LOC_ACCESS_ERR   = 8,
    CPS_WC_REM_INV_REQ_ERR  = 9,
    CPS_WC_REM_ACCESS_ERR   = 10,
    CPS_WC_REM_OP_ERR       = 11,
    CPS_WC_RETRY_EXC_ERR    = 12,
    CPS_WC_RNR_RETRY_EXC_ERR = 13
};

/* Memory key states and rights */
#define CPS_KEY_STATE_FREE          0u
#define CPS_KEY_STATE_VALID         1u
#define CPS_KEY_STATE_INVALID       2u
#define CPS_ACCESS_LOCAL_WRITE      (1u << 0)
#define CPS_ACCESS_REMOTE_WRITE     (1u << 1)
#define CPS_ACCESS_REMOTE_READ      (1u << 2)
#define CPS_ACCESS_REMOTE_ATOMIC    (1u << 3)

/* Counters */
enum cps_counter {
    CPS_CNT_RX_PACKETS      = 0,
    CPS_CNT_TX_PACKETS      = 1,
    CPS_CNT_DROP_ICRC       = 2,
    CPS_CNT_DROP_LINK_BAD   = 3,
    CPS_CNT_DROP_HEADER     = 4,
    CPS_CNT_DROP_DLID       = 5,
    CPS_CNT_DROP_DGID       = 6,
    CPS_CNT_DROP_PKEY       = 7,
    CPS_CNT_DROP_QKEY       = 8,
    CPS_CNT_DROP_QP_STATE   = 9,
    CPS_CNT_DROP_OPCODE     = 10,
    CPS_CNT_DROP_DEST_QP    = 11,
    /* 12 is reserved and reads 0 */
    CPS_CNT_DROP_UNSUPPORTED = 13,
    CPS_CNT_ACK_QUEUE_FULL  = 14,
    CPS_CNT_DUP_REQUESTS    = 15,
    CPS_CNT_SEQ_NAKS        = 16,
    CPS_CNT_RNR_NAKS        = 17,
    CPS_CNT_CQ_DISCARDS     = 18,
    CPS_CNT_STALE_JOBS      = 19,
    CPS_CNT_DOORBELL_DROPS  = 20,
    CPS_CNT_ACK_DROPS       = 21,
    CPS_CNT_TIMEOUTS        = 22,
    CPS_CNT_REWINDS         = 23,
    CPS_CNT_RNR_WAITS       = 24,
    CPS_CNT_HOST_ERRORS     = 25,
    CPS_CNT_EVENT_DROPS     = 26,
    CPS_CNT_DUP_DROPS       = 27,
    CPS_NUM_COUNTERS        = 28
};

/*
 * Host-memory layouts. Everything is little-endian: bit n of an entry is bit
 * n % 8 of byte n / 8. A field is named by its first bit and width, and is
 * read and written with CPS_GET and CPS_SET, for example
 * CPS_SET(&qpc, CPS_QPC_STATE, CPS_QPS_INIT).
 */
struct cps_qp_ctx {
    uint8_t common[32];
    uint8_t req[32];
    uint8_t resp[32];
};

struct cps_qpc_entry {
    struct cps_qp_ctx ctx;
    uint8_t rsvd[32];
};

/* ModifyQp and CreateQp parameter block: mask, then the context image */
struct cps_modify_qp_param {
    uint8_t mask[32];
    struct cps_qp_ctx ctx;
};

struct cps_cqc { uint8_t bytes[32]; };
struct cps_srqc { uint8_t bytes[32]; };
struct cps_ah { uint8_t bytes[32]; };
struct cps_recv_wqe { uint8_t bytes[32]; };
struct cps_cqe { uint8_t bytes[32]; };
struct cps_key_entry { uint8_t bytes[64]; };
struct cps_event { uint8_t bytes[16]; };
struct cps_defer_entry { uint8_t bytes[4]; };
typedef uint64_t cps_pte_t;

/* A send-queue slot: the WQE, then its inline payload */
struct cps_send_wqe {
    uint8_t wqe[64];
    uint8_t inline_data[64];
};

CPS_STATIC_ASSERT(sizeof(struct cps_qp_ctx) == 96, "QP context is 96 B");
CPS_STATIC_ASSERT(sizeof(struct cps_qpc_entry) == 128, "QP context stride is 128 B");
CPS_STATIC_ASSERT(sizeof(struct cps_modify_qp_param) == 128, "parameter block is 128 B");
CPS_STATIC_ASSERT(sizeof(struct cps_cqc) == 32, "CQ context is 32 B");
CPS_STATIC_ASSERT(sizeof(struct cps_srqc) == 32, "SRQ context is 32 B");
CPS_STATIC_ASSERT(sizeof(struct cps_ah) == 32, "address handle is 32 B");
CPS_STATIC_ASSERT(sizeof(struct cps_send_wqe) == 128, "send slot is 128 B");
CPS_STATIC_ASSERT(sizeof(struct cps_recv_wqe) == 32, "receive WQE is 32 B");
CPS_STATIC_ASSERT(sizeof(struct cps_cqe) == 32, "CQE is 32 B");
CPS_STATIC_ASSERT(sizeof(struct cps_key_entry) == 64, "key entry is 64 B");
CPS_STATIC_ASSERT(sizeof(cps_pte_t) == 8, "page-table entry is 8 B");
CPS_STATIC_ASSERT(sizeof(struct cps_event) == 16, "event entry is 16 B");
CPS_STATIC_ASSERT(sizeof(struct cps_defer_entry) == 4, "deferred ring entry is 4 B");

/* Field positions: first bit, width. QP fields count from the start of struct cps_qp_ctx. */
/* QP context, common bank */
#define CPS_QPC_STATE         0, 3
#define CPS_QPC_SVC           3, 2
#define CPS_QPC_MTU           5, 3
#define CPS_QPC_PKEY_INDEX    8, 4
#define CPS_QPC_REMOTE_QPN    12, 24
#define CPS_QPC_AHN           36, 16
#define CPS_QPC_PD            52, 16
#define CPS_QPC_EPOCH         68, 8
#define CPS_QPC_RQ_BASE       76, 59
#define CPS_QPC_RQ_LOG_SIZE   135, 5
#define CPS_QPC_RQ_PI         140, 16
#define CPS_QPC_RQ_CI         156, 16
#define CPS_QPC_RECV_CQN      172, 16
#define CPS_QPC_SEND_CQN      188, 16
#define CPS_QPC_SRQN          204, 16
#define CPS_QPC_USE_SRQ       220, 1
#define CPS_QPC_IN_DEFER_RING 221, 1
#define CPS_QPC_SIG_ALL       222, 1
#define CPS_QPC_MIN_RNR_TIMER 223, 5
#define CPS_QPC_RESP_RES_USED 228, 5
#define CPS_QPC_RESP_RES_TAIL 233, 4
#define CPS_QPC_RESP_DEPTH    237, 5
#define CPS_QPC_FLUSH_CAUSE   242, 4
#define CPS_QPC_FLUSH_OWED    246, 1
#define CPS_QPC_FLUSH_CLAIM   247, 1
#define CPS_QPC_FLUSH_FAILED  248, 1

/* QP context, requester bank */
#define CPS_QPC_SQ_BASE        256, 57
#define CPS_QPC_SQ_LOG_SIZE    313, 5
#define CPS_QPC_SQ_PI          318, 16
#define CPS_QPC_SQ_CI          334, 16
#define CPS_QPC_NEXT_PSN       350, 24
#define CPS_QPC_UNA_PSN        374, 24
#define CPS_QPC_SEND_IDX       398, 16
#define CPS_QPC_SEND_OFFSET    414, 31
#define CPS_QPC_ACTIVE         445, 1
#define CPS_QPC_ACT_IDX        446, 9
#define CPS_QPC_MAX_RD_ATOMIC  455, 5
#define CPS_QPC_RETRY_INIT     460, 3
#define CPS_QPC_RNR_RETRY_INIT 463, 3
#define CPS_QPC_RETRY_LEFT     466, 3
#define CPS_QPC_RNR_RETRY_LEFT 469, 3
#define CPS_QPC_TIMEOUT        472, 5
#define CPS_QPC_RNR_WAIT       477, 1
#define CPS_QPC_TIMER_ARMED    478, 1
#define CPS_QPC_EXPIRY_TICK    479, 27
#define CPS_QPC_IMPLICIT_NAK   506, 1
#define CPS_QPC_TIMER_PARK     507, 1
#define CPS_QPC_PARK_STARTED   508, 4

/* QP context, responder bank */
#define CPS_QPC_EPSN          512, 24
#define CPS_QPC_MSN           536, 24
#define CPS_QPC_PLACE_VA      560, 64
#define CPS_QPC_PLACE_KEY     624, 32
#define CPS_QPC_PLACE_REMAIN  656, 31
#define CPS_QPC_RECV_BYTES    687, 31
#define CPS_QPC_QKEY          718, 32
#define CPS_QPC_PLACE_KIND    750, 2
#define CPS_QPC_RNR_SUPPRESS  752, 1
#define CPS_QPC_NAK_SUPPRESS  753, 1
#define CPS_QPC_OWED_ACK      754, 1
#define CPS_QPC_ERR_CAUSE     755, 4

/* CQ context */
#define CPS_CQC_BASE       0, 59
#define CPS_CQC_LOG_SIZE   59, 5
#define CPS_CQC_PI         64, 16
#define CPS_CQC_CI         80, 16
#define CPS_CQC_DISC_COUNT 96, 16
#define CPS_CQC_IN_ERROR   112, 1
#define CPS_CQC_ARM        113, 2
/* Bits 1:0 of eqn select the event queue */
#define CPS_CQC_EQN        115, 8

/* SRQ context */
#define CPS_SRQC_BASE     0, 59
#define CPS_SRQC_LOG_SIZE 59, 5
#define CPS_SRQC_PI       64, 16
#define CPS_SRQC_CI       80, 16
#define CPS_SRQC_LIMIT    96, 16
#define CPS_SRQC_PD       112, 16
#define CPS_SRQC_VALID    128, 1

/* Address handle */
#define CPS_AH_DLID          0, 16
#define CPS_AH_SL            16, 4
#define CPS_AH_SRC_PATH_BITS 20, 7
#define CPS_AH_GRH           30, 1
#define CPS_AH_SGID_INDEX    31, 4
#define CPS_AH_DGID_LO       35, 64
#define CPS_AH_DGID_HI       99, 64
#define CPS_AH_FLOW_LABEL    163, 20
#define CPS_AH_TCLASS        183, 8
#define CPS_AH_HOP_LIMIT     191, 8

/* Send WQE */
#define CPS_SWQE_OPCODE        0, 4
#define CPS_SWQE_SIGNALED      12, 1
#define CPS_SWQE_SOLICITED     13, 1
#define CPS_SWQE_INLINE_DATA   14, 1
#define CPS_SWQE_FENCE         15, 1
#define CPS_SWQE_LENGTH        32, 32
#define CPS_SWQE_IMM_INV       64, 32
#define CPS_SWQE_LKEY          96, 32
#define CPS_SWQE_LADDR         128, 64
#define CPS_SWQE_RKEY          192, 32
#define CPS_SWQE_RADDR         224, 64
#define CPS_SWQE_SWAP_ADD      288, 64
#define CPS_SWQE_COMPARE       352, 64
#define CPS_SWQE_UD_REMOTE_QPN 416, 24
#define CPS_SWQE_UD_QKEY       448, 32
#define CPS_SWQE_UD_AHN        480, 16

/* Receive WQE */
#define CPS_RWQE_LADDR  0, 64
#define CPS_RWQE_LKEY   64, 32
#define CPS_RWQE_LENGTH 96, 32

/* CQE */
#define CPS_CQE_OPCODE     0, 8
#define CPS_CQE_STATUS     8, 8
#define CPS_CQE_IMM_VALID  16, 1
#define CPS_CQE_INV_VALID  17, 1
#define CPS_CQE_IS_RECV    18, 1
#define CPS_CQE_SOLICITED  19, 1
#define CPS_CQE_GRH        20, 1
#define CPS_CQE_QPN        24, 16
#define CPS_CQE_WQE_IDX    40, 16
#define CPS_CQE_BYTE_LEN   56, 32
#define CPS_CQE_IMM_INV    88, 32
#define CPS_CQE_SRC_QP     120, 24
#define CPS_CQE_SLID       144, 16
#define CPS_CQE_SL         164, 4
#define CPS_CQE_PKEY_INDEX 168, 4
#define CPS_CQE_OWNER      255, 1

/* Memory key entry */
#define CPS_KEY_KEY_BYTE   0, 8
#define CPS_KEY_PD         8, 16
#define CPS_KEY_STATE      24, 2
#define CPS_KEY_RIGHTS     32, 4
#define CPS_KEY_PAGE_2M    40, 1
#define CPS_KEY_GENERATION 48, 8
#define CPS_KEY_BASE_VA    56, 64
#define CPS_KEY_LENGTH     120, 64
#define CPS_KEY_PT_ADDR    184, 64

/* Event queue entry */
#define CPS_EVENT_EVENT_TYPE 0, 8
#define CPS_EVENT_NUMBER     8, 24
#define CPS_EVENT_CAUSE      32, 4
#define CPS_EVENT_OWNER      127, 1

/* Deferred ring entry */
#define CPS_DEFER_QPN 0, 16

/* Fields of at most 64 bits; a 128-bit GID is two of them (_LO, _HI) */
static inline uint64_t cps_field_get(const void *entry, unsigned lsb, unsigned width)
{
    const uint8_t *bytes = (const uint8_t *)entry;
    uint64_t value = 0;
    for (unsigned i = 0; i < width; i++) {
        unsigned bit = lsb + i;
        value |= (uint64_t)((bytes[bit / 8] >> (bit % 8)) & 1u) << i;
    }
    return value;
}

static inline void cps_field_set(void *entry, unsigned lsb, unsigned width, uint64_t value)
{
    uint8_t *bytes = (uint8_t *)entry;
    for (unsigned i = 0; i < width; i++) {
        unsigned bit = lsb + i;
        uint8_t mask = (uint8_t)(1u << (bit % 8));
        if ((value >> i) & 1u) {
            bytes[bit / 8] |= mask;
        } else {
            bytes[bit / 8] &= (uint8_t)~mask;
        }
    }
}

/* The field argument expands to "lsb, width" */
#define CPS_GET(entry, field)        cps_field_get((entry), field)
#define CPS_SET(entry, field, value) cps_field_set((entry), field, (value))

static inline void cps_modify_select(struct cps_modify_qp_param *param, enum cps_modify_mask bit)
{
    param->mask[bit / 8] |= (uint8_t)(1u << (bit % 8));
}

#ifdef __cplusplus
}
#endif

#endif /* CPS_REGS_H */
