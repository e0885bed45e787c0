/* Insular-PCIeSW management registers */
#ifndef INS_REGS_H
#define INS_REGS_H

/* Identification */
#define INS_ID                          0x0000u
#define INS_ID_VALUE                    0x494E5357u
#define INS_VERSION                     0x0004u
#define INS_VERSION_MINOR_MASK          0x0000FFFFu
#define INS_VERSION_MINOR_SHIFT         0
#define INS_VERSION_MAJOR_MASK          0xFFFF0000u
#define INS_VERSION_MAJOR_SHIFT         16
#define INS_CONFIG                      0x0008u
#define INS_CONFIG_PORTS_MASK           0x0000001Fu
#define INS_CONFIG_PORTS_SHIFT          0
#define INS_CONFIG_PLANES_MASK          0x00000700u
#define INS_CONFIG_PLANES_SHIFT         8
#define INS_CONFIG_VCS_MASK             0x00030000u
#define INS_CONFIG_VCS_SHIFT            16

/* Port roles, two bits per port */
#define INS_ROLE                        0x0010u
#define INS_ROLE_ACTIVE                 0x0014u
#define INS_ROLE_SHIFT(p)               (2 * (p))
#define INS_ROLE_MASK(p)                (0x3u << INS_ROLE_SHIFT(p))
#define INS_ROLE_DOWN                   0x0u
#define INS_ROLE_UP                     0x1u
#define INS_ROLE_ISW                    0x2u
#define INS_UPSTREAM                    0x0018u
#define INS_UPSTREAM_PORT_MASK          0x0000000Fu
#define INS_UPSTREAM_PORT_SHIFT         0
#define INS_UPSTREAM_ERROR_MASK         0x00000100u
#define INS_UPSTREAM_ERROR_SHIFT        8

/* Traffic class map, one bit per TC */
#define INS_TC_VC                       0x0020u
#define INS_TC_VC_ACTIVE                0x0024u
#define INS_TC_VC_MASK(tc)              (0x1u << (tc))

/* Planes and policy */
#define INS_PLANE_ENABLE                0x0030u
#define INS_PLANE_ENABLE_MASK(k)        (0x1u << (k))
#define INS_PLANE_STATE                 0x0034u
#define INS_PLANE_STATE_SHIFT(k)        (2 * (k))
#define INS_PLANE_STATE_MASK(k)         (0x3u << INS_PLANE_STATE_SHIFT(k))
#define INS_PLANE_ACTIVE                0x0u
#define INS_PLANE_DRAINING              0x1u
#define INS_PLANE_DISABLED              0x2u
#define INS_VC_POLICY                   0x0038u
#define INS_VC_POLICY_ADAPTIVE_MASK(v)  (0x1u << (v))

/* Balancer and congestion settings */
#define INS_PROF_WINDOW                 0x0040u
#define INS_PROF_WINDOW_MASK            0x0000FFFFu
#define INS_TOLERANCE                   0x0044u
#define INS_TOLERANCE_MASK              0x000000FFu
#define INS_PAIR_LIMIT                  0x0048u
#define INS_PAIR_LIMIT_MASK             0x000000FFu
#define INS_CONG_THRESHOLD              0x0050u
#define INS_CONG_THRESHOLD_MASK         0x000003FFu
#define INS_CONG_HYSTERESIS             0x0054u
#define INS_CONG_HYSTERESIS_MASK        0x000003FFu
#define INS_FLAG_THRESHOLD              0x0058u
#define INS_FLAG_THRESHOLD_MASK         0x0000001Fu
#define INS_FLAG_HYSTERESIS             0x005Cu
#define INS_FLAG_HYSTERESIS_MASK        0x0000001Fu
#define INS_NOTICE_INTERVAL             0x0060u
#define INS_NOTICE_INTERVAL_MASK        0x0000FFFFu
#define INS_NOTICE_GLOBAL_INTERVAL      0x0064u
#define INS_NOTICE_GLOBAL_INTERVAL_MASK 0x0000FFFFu
#define INS_NOTICE_VENDOR_ID            0x0068u
#define INS_NOTICE_VENDOR_ID_MASK       0x0000FFFFu
#define INS_VC_WEIGHT                   0x006Cu
#define INS_VC_WEIGHT_SHIFT(v)          (4 * (v))
#define INS_VC_WEIGHT_MASK(v)           (0xFu << INS_VC_WEIGHT_SHIFT(v))

/* Events */
#define INS_EVENT_STATUS                0x0080u
#define INS_EVENT_ENABLE                0x0084u
#define INS_EVENT_PENDING               0x0088u
#define INS_EVENT_PLANE_DISABLED_MASK(k) (0x1u << (k))
#define INS_EVENT_DISABLE_REFUSED_MASK  0x00000010u
#define INS_EVENT_ERROR_LOGGED_MASK     0x00000020u
#define INS_EVENT_LOG_OVERFLOW_MASK     0x00000040u
#define INS_EVENT_PEER_NOTICE_MASK(p)   (0x1u << (16 + (p)))

/* Error log */
#define INS_ERRLOG_COUNT                0x00A0u
#define INS_ERRLOG_COUNT_MASK           0x0000001Fu
#define INS_ERRLOG_OVERFLOW             0x00A4u
#define INS_ERRLOG_OVERFLOW_MASK        0x0000FFFFu
#define INS_ERRLOG_CTRL                 0x00A8u
#define INS_ERRLOG_CTRL_POP_MASK        0x00000001u
#define INS_ERRLOG_CTRL_CLEAR_OVERFLOW_MASK 0x00000002u
#define INS_ERRLOG_INFO                 0x00B0u
#define INS_ERRLOG_INFO_VALID_MASK      0x00000001u
#define INS_ERRLOG_INFO_PORT_MASK       0x00000F00u
#define INS_ERRLOG_INFO_PORT_SHIFT      8
#define INS_ERRLOG_INFO_KIND_MASK       0x00070000u
#define INS_ERRLOG_INFO_KIND_SHIFT      16
#define INS_ERRLOG_HDR(n)               (0x00B4u + 4u * (n))
#define INS_ERR_MALFORMED               1u
#define INS_ERR_OVERFLOW                2u
#define INS_ERR_UR                      3u
#define INS_ERR_UNEXP_CPL               4u
#define INS_ERR_POISONED                5u

/* Statistics */
#define INS_STATS_CTRL                  0x00E0u
#define INS_STATS_CTRL_CLEAR_MASK       0x00000001u
#define INS_STATS(p)                    (0x1000u + 0x20u * (p))
#define INS_STATS_RX_TLPS               0x00u
#define INS_STATS_RX_DWORDS             0x04u
#define INS_STATS_RX_DROPS              0x08u
#define INS_STATS_TX_TLPS               0x10u
#define INS_STATS_TX_DWORDS             0x14u
#define INS_STATS_TX_DROPS              0x18u

/* Peer congestion notices, per port */
#define INS_PEER_NOTICES(p)             (0x0100u + 8u * (p))
#define INS_PEER_LAST(p)                (0x0104u + 8u * (p))

/* Congestion notice payload, dword 3 of the message header */
#define INS_NOTICE_FORMAT               0x1u
#define INS_NOTICE_FORMAT_MASK          0xF0000000u
#define INS_NOTICE_FORMAT_SHIFT         28
#define INS_NOTICE_EGRESS_MASK          0x0F000000u
#define INS_NOTICE_EGRESS_SHIFT         24
#define INS_NOTICE_VC_MASK              0x00800000u
#define INS_NOTICE_VC_SHIFT             23
#define INS_NOTICE_LEVEL_MASK           0x007F0000u
#define INS_NOTICE_LEVEL_SHIFT          16
#define INS_NOTICE_HOLD_MASK            0x0000FFFFu

#endif
