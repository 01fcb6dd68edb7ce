/* ========================================================================== */
/* ick_fab_regs.h : cell-fabric interface register offsets and fields         */
/* ========================================================================== */
#ifndef ICK_FAB_REGS_H
#define ICK_FAB_REGS_H

#include <stdint.h>

/* -------------------------------------------------------------------------- */
/* Build sizes                                                                */
/* -------------------------------------------------------------------------- */
#ifndef ICK_FAB_NUM_NODES
#define ICK_FAB_NUM_NODES               32u
#endif
#ifndef ICK_FAB_NUM_LINKS
#define ICK_FAB_NUM_LINKS               4u
#endif
#define ICK_FAB_TX_FLOW_WORDS           ((ICK_FAB_NUM_NODES + 15u) / 16u)

/* -------------------------------------------------------------------------- */
/* Identification, status and errors                                          */
/* -------------------------------------------------------------------------- */
#define ICK_FAB_ID                      0x0000u
#define ICK_FAB_STATUS                  0x0004u
#define ICK_FAB_ERROR                   0x0008u
#define ICK_FAB_LINK_UP                 0x0010u
#define ICK_FAB_RX_FLOW_UP              0x0014u
#define ICK_FAB_TX_FLOW_STATE(w)        (0x0018u + 0x4u * (uint32_t)(w))

#define ICK_FAB_ID_VALUE                0x49434602u

#define ICK_FAB_STATUS_NODE_ACTIVE      (1u << 0)
#define ICK_FAB_STATUS_NODE_ENABLED     (1u << 1)
#define ICK_FAB_ERROR_OUT_OF_WINDOW     (1u << 0)
#define ICK_FAB_ERROR_NO_CREDIT         (1u << 1)
#define ICK_FAB_ERROR_LINK_DISCARDED    (1u << 2)

/* Sender flow state of destination d */
#define ICK_FAB_TX_FLOW_WORD(d)         ((uint32_t)(d) / 16u)
#define ICK_FAB_TX_FLOW_SHIFT(d)        (2u * ((uint32_t)(d) % 16u))
#define ICK_FAB_TX_FLOW_MASK            0x3u

#define ICK_FAB_TX_DOWN                 0u
#define ICK_FAB_TX_INIT                 1u
#define ICK_FAB_TX_WAIT                 2u
#define ICK_FAB_TX_UP                   3u

/* -------------------------------------------------------------------------- */
/* Node and flow configuration                                                */
/* -------------------------------------------------------------------------- */
#define ICK_FAB_NODE_CONTROL            0x0100u
#define ICK_FAB_NODE_ID                 0x0104u
#define ICK_FAB_PEER_ENABLE             0x0108u
#define ICK_FAB_LINK_ENABLE             0x010Cu
#define ICK_FAB_QUANTUM                 0x0110u
#define ICK_FAB_RATE                    0x0114u
#define ICK_FAB_BUCKET_DEPTH            0x0118u
#define ICK_FAB_LOSS_TIMEOUT            0x011Cu
#define ICK_FAB_QUIET_TIME              0x0120u
#define ICK_FAB_REFRESH_PERIOD          0x0124u
#define ICK_FAB_STATUS_STEP             0x0128u
#define ICK_FAB_WEIGHT(s)               (0x0200u + 0x4u * (uint32_t)(s))

#define ICK_FAB_NODE_CONTROL_ENABLE     (1u << 0)
#define ICK_FAB_QUANTUM_MASK            0xFFu
#define ICK_FAB_RATE_MASK               0x3FFu
#define ICK_FAB_WEIGHT_MASK             0xFFu
#define ICK_FAB_TIME_MASK               0xFFFFu

/* Field limits, outside which a write is refused */
#define ICK_FAB_QUANTUM_MIN             4u
#define ICK_FAB_RATE_MAX                512u
#define ICK_FAB_RATE_ONE                256u
#define ICK_FAB_REFRESH_PERIOD_MIN      64u
#define ICK_FAB_STATUS_STEP_MIN         1u

/* -------------------------------------------------------------------------- */
/* Per-source receive counters                                                */
/* -------------------------------------------------------------------------- */
#define ICK_FAB_RX_STRIDE               0x20u
#define ICK_FAB_RX_DELIVERED(s)         (0x1000u + ICK_FAB_RX_STRIDE * (uint32_t)(s))
#define ICK_FAB_RX_LOST(s)              (0x1004u + ICK_FAB_RX_STRIDE * (uint32_t)(s))
#define ICK_FAB_RX_STALE(s)             (0x1008u + ICK_FAB_RX_STRIDE * (uint32_t)(s))
#define ICK_FAB_RX_DUPLICATE(s)         (0x100Cu + ICK_FAB_RX_STRIDE * (uint32_t)(s))
#define ICK_FAB_RX_OUT_OF_WINDOW(s)     (0x1010u + ICK_FAB_RX_STRIDE * (uint32_t)(s))
#define ICK_FAB_RX_FLOW_DOWN(s)         (0x1014u + ICK_FAB_RX_STRIDE * (uint32_t)(s))
#define ICK_FAB_RX_RESTART(s)           (0x1018u + ICK_FAB_RX_STRIDE * (uint32_t)(s))

/* -------------------------------------------------------------------------- */
/* Per-destination transmit counters                                          */
/* -------------------------------------------------------------------------- */
#define ICK_FAB_TX_STRIDE               0x10u
#define ICK_FAB_TX_SENT(d)              (0x2000u + ICK_FAB_TX_STRIDE * (uint32_t)(d))
#define ICK_FAB_TX_NO_CREDIT(d)         (0x2004u + ICK_FAB_TX_STRIDE * (uint32_t)(d))
#define ICK_FAB_TX_FLOW_DOWN(d)         (0x2008u + ICK_FAB_TX_STRIDE * (uint32_t)(d))

/* -------------------------------------------------------------------------- */
/* Per-link counters                                                          */
/* -------------------------------------------------------------------------- */
#define ICK_FAB_LINK_STRIDE             0x20u
#define ICK_FAB_LINK_SENT(k)            (0x3000u + ICK_FAB_LINK_STRIDE * (uint32_t)(k))
#define ICK_FAB_LINK_RECEIVED(k)        (0x3004u + ICK_FAB_LINK_STRIDE * (uint32_t)(k))
#define ICK_FAB_LINK_CHECK_ERROR(k)     (0x3008u + ICK_FAB_LINK_STRIDE * (uint32_t)(k))
#define ICK_FAB_LINK_HEADER_ERROR(k)    (0x300Cu + ICK_FAB_LINK_STRIDE * (uint32_t)(k))
#define ICK_FAB_LINK_DISCARDED(k)       (0x3010u + ICK_FAB_LINK_STRIDE * (uint32_t)(k))

/* -------------------------------------------------------------------------- */
/* Reset values                                                               */
/* -------------------------------------------------------------------------- */
#define ICK_FAB_PEER_ENABLE_RESET       ((ICK_FAB_NUM_NODES == 32u) ? 0xFFFFFFFFu : \
                                         ((1u << ICK_FAB_NUM_NODES) - 1u))
#define ICK_FAB_LINK_ENABLE_RESET       ((1u << ICK_FAB_NUM_LINKS) - 1u)
#define ICK_FAB_QUANTUM_RESET           8u
#define ICK_FAB_WEIGHT_RESET            1u
#define ICK_FAB_RATE_RESET              512u
#define ICK_FAB_BUCKET_DEPTH_RESET      64u
#define ICK_FAB_LOSS_TIMEOUT_RESET      4096u
#define ICK_FAB_QUIET_TIME_RESET        4096u
#define ICK_FAB_REFRESH_PERIOD_RESET    1024u
#define ICK_FAB_STATUS_STEP_RESET       32u

#endif
