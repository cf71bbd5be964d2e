/* Ardabil-SPC constants for C */

#ifndef ARD_CONST_H
#define ARD_CONST_H

/* The values mirror rtl/ard_defs.vh, and the model self-test fails on any
 * difference. The register header is read first and wins where both
 * define a name, so a test may include either header in any order. */
#include "ard_regs.h"

/* Fixed latencies (cycles) */
#ifndef ARD_L
#define ARD_L 96
#endif
#ifndef ARD_D
#define ARD_D 16
#endif
#ifndef ARD_PARSE_LAST
#define ARD_PARSE_LAST 6
#endif
#ifndef ARD_PARSE_WINDOW
#define ARD_PARSE_WINDOW 256
#endif
#ifndef ARD_IPV6_EXT_LIMIT
#define ARD_IPV6_EXT_LIMIT 192
#endif
#ifndef ARD_IPV6_EXT_MAX
#define ARD_IPV6_EXT_MAX 4
#endif
#ifndef ARD_CLS_LAT
#define ARD_CLS_LAT 24
#endif
#ifndef ARD_FLOW_LAT
#define ARD_FLOW_LAT 8
#endif
#ifndef ARD_SLOT_TO_VERDICT
#define ARD_SLOT_TO_VERDICT (ARD_CLS_LAT + ARD_FLOW_LAT)
#endif
#ifndef ARD_TICK_CYCLES
#define ARD_TICK_CYCLES 450
#endif

/* Slot rotation and rings */
#ifndef ARD_SLOT_PORT0
#define ARD_SLOT_PORT0 0
#endif
#ifndef ARD_SLOT_PORT1
#define ARD_SLOT_PORT1 1
#endif
#ifndef ARD_SLOT_MAINT
#define ARD_SLOT_MAINT 2
#endif
#ifndef ARD_SEQ_W
#define ARD_SEQ_W 7
#endif
#ifndef ARD_RING_DEPTH
#define ARD_RING_DEPTH 128
#endif
#ifndef ARD_KEY_FIFO_DEPTH
#define ARD_KEY_FIFO_DEPTH 8
#endif

/* Address line */
#ifndef ARD_ADDR_W
#define ARD_ADDR_W 128
#endif
#ifndef ARD_LINE_W
#define ARD_LINE_W 129
#endif

/* Exception classes */
#ifndef ARD_EXC_NONE
#define ARD_EXC_NONE 0
#endif
#ifndef ARD_EXC_MAC_ERROR
#define ARD_EXC_MAC_ERROR 1
#endif
#ifndef ARD_EXC_L2_RUNT
#define ARD_EXC_L2_RUNT 2
#endif
#ifndef ARD_EXC_NON_IP
#define ARD_EXC_NON_IP 3
#endif
#ifndef ARD_EXC_IPV4_HDR
#define ARD_EXC_IPV4_HDR 4
#endif
#ifndef ARD_EXC_IPV6_HDR
#define ARD_EXC_IPV6_HDR 5
#endif
#ifndef ARD_EXC_IPV6_EXT
#define ARD_EXC_IPV6_EXT 6
#endif
#ifndef ARD_EXC_L3_TRUNC
#define ARD_EXC_L3_TRUNC 7
#endif
#ifndef ARD_EXC_L4_TRUNC
#define ARD_EXC_L4_TRUNC 8
#endif
#ifndef ARD_EXC_TCP_HDR
#define ARD_EXC_TCP_HDR 9
#endif
#ifndef ARD_EXC_LATE
#define ARD_EXC_LATE 10
#endif

/* Protocol numbers */
#ifndef ARD_PROTO_ICMP
#define ARD_PROTO_ICMP 1
#endif
#ifndef ARD_PROTO_TCP
#define ARD_PROTO_TCP 6
#endif
#ifndef ARD_PROTO_UDP
#define ARD_PROTO_UDP 17
#endif
#ifndef ARD_PROTO_ICMPV6
#define ARD_PROTO_ICMPV6 58
#endif

/* TCP flag bits */
#ifndef ARD_TCP_FIN
#define ARD_TCP_FIN 0
#endif
#ifndef ARD_TCP_SYN
#define ARD_TCP_SYN 1
#endif
#ifndef ARD_TCP_RST
#define ARD_TCP_RST 2
#endif
#ifndef ARD_TCP_PSH
#define ARD_TCP_PSH 3
#endif
#ifndef ARD_TCP_ACK
#define ARD_TCP_ACK 4
#endif
#ifndef ARD_TCP_URG
#define ARD_TCP_URG 5
#endif
#ifndef ARD_TCP_ECE
#define ARD_TCP_ECE 6
#endif
#ifndef ARD_TCP_CWR
#define ARD_TCP_CWR 7
#endif

/* Parser key layout (LSB first) */
#ifndef ARD_KEY_EXC_LSB
#define ARD_KEY_EXC_LSB 0
#endif
#ifndef ARD_KEY_FAM_LSB
#define ARD_KEY_FAM_LSB 4
#endif
#ifndef ARD_KEY_SRC_LSB
#define ARD_KEY_SRC_LSB 5
#endif
#ifndef ARD_KEY_DST_LSB
#define ARD_KEY_DST_LSB 133
#endif
#ifndef ARD_KEY_SPORT_LSB
#define ARD_KEY_SPORT_LSB 261
#endif
#ifndef ARD_KEY_DPORT_LSB
#define ARD_KEY_DPORT_LSB 277
#endif
#ifndef ARD_KEY_PROTO_LSB
#define ARD_KEY_PROTO_LSB 293
#endif
#ifndef ARD_KEY_FRAG_LSB
#define ARD_KEY_FRAG_LSB 301
#endif
#ifndef ARD_KEY_FLAGS_LSB
#define ARD_KEY_FLAGS_LSB 302
#endif
#ifndef ARD_KEY_SEQ_LSB
#define ARD_KEY_SEQ_LSB 310
#endif
#ifndef ARD_KEY_ACK_LSB
#define ARD_KEY_ACK_LSB 342
#endif
#ifndef ARD_KEY_WIN_LSB
#define ARD_KEY_WIN_LSB 374
#endif
#ifndef ARD_KEY_WSCALE_LSB
#define ARD_KEY_WSCALE_LSB 390
#endif
#ifndef ARD_KEY_WSOK_LSB
#define ARD_KEY_WSOK_LSB 394
#endif
#ifndef ARD_KEY_PAYLEN_LSB
#define ARD_KEY_PAYLEN_LSB 395
#endif
#ifndef ARD_KEY_PSEQ_LSB
#define ARD_KEY_PSEQ_LSB 411
#endif
#ifndef ARD_KEY_W
#define ARD_KEY_W 418
#endif

/* Rule actions */
#ifndef ARD_ACT_DENY
#define ARD_ACT_DENY 0
#endif
#ifndef ARD_ACT_ALLOW
#define ARD_ACT_ALLOW 1
#endif
#ifndef ARD_ACT_CREATE
#define ARD_ACT_CREATE 2
#endif
#ifndef ARD_ACT_CHECK
#define ARD_ACT_CHECK 3
#endif

/* Rule identifiers */
#ifndef ARD_RFC_RULES
#define ARD_RFC_RULES 4096
#endif
#ifndef ARD_OVL_RULES
#define ARD_OVL_RULES 256
#endif
#ifndef ARD_OVL_BASE
#define ARD_OVL_BASE 4096
#endif
#ifndef ARD_RULE_NONE
#define ARD_RULE_NONE 8191
#endif
#ifndef ARD_NUM_RULES
#define ARD_NUM_RULES 4352
#endif

/* Classification result */
#ifndef ARD_CLS_MATCH_LSB
#define ARD_CLS_MATCH_LSB 0
#endif
#ifndef ARD_CLS_ACT_LSB
#define ARD_CLS_ACT_LSB 1
#endif
#ifndef ARD_CLS_RULE_LSB
#define ARD_CLS_RULE_LSB 3
#endif

/* Labels */
#ifndef ARD_LABEL_W
#define ARD_LABEL_W 11
#endif
#ifndef ARD_LBL_WAYS
#define ARD_LBL_WAYS 9
#endif
#ifndef ARD_LBL_BOUNDS
#define ARD_LBL_BOUNDS 8
#endif
#ifndef ARD_LBL_LEVELS
#define ARD_LBL_LEVELS 4
#endif
#ifndef ARD_LBL_L1_NODES
#define ARD_LBL_L1_NODES 1
#endif
#ifndef ARD_LBL_L2_NODES
#define ARD_LBL_L2_NODES 9
#endif
#ifndef ARD_LBL_L3_NODES
#define ARD_LBL_L3_NODES 81
#endif
#ifndef ARD_LBL_L4_NODES
#define ARD_LBL_L4_NODES 729
#endif
#ifndef ARD_LBL_LEAF_W
#define ARD_LBL_LEAF_W 12
#endif
#ifndef ARD_LBL_NODE_W
#define ARD_LBL_NODE_W (ARD_LBL_BOUNDS * ARD_LINE_W)
#endif
#ifndef ARD_LBL_LEAF_NODE_W
#define ARD_LBL_LEAF_NODE_W (ARD_LBL_NODE_W + ARD_LBL_WAYS * ARD_LBL_LEAF_W)
#endif

/* RFC tables */
#ifndef ARD_PH0_PORT_DEPTH
#define ARD_PH0_PORT_DEPTH 65536
#endif
#ifndef ARD_PH0_PROTO_DEPTH
#define ARD_PH0_PROTO_DEPTH 4096
#endif
#ifndef ARD_T1_DEPTH
#define ARD_T1_DEPTH 65536
#endif
#ifndef ARD_T2_DEPTH
#define ARD_T2_DEPTH 131072
#endif
#ifndef ARD_T3_DEPTH
#define ARD_T3_DEPTH 65536
#endif
#ifndef ARD_T3_MATCH_BIT
#define ARD_T3_MATCH_BIT 15
#endif
#ifndef ARD_T3_ACT_LSB
#define ARD_T3_ACT_LSB 13
#endif
#ifndef ARD_T3_RULE_LSB
#define ARD_T3_RULE_LSB 0
#endif

/* Host table identifiers */
#ifndef ARD_T_LBL_SRC1
#define ARD_T_LBL_SRC1 0
#endif
#ifndef ARD_T_LBL_SRC2
#define ARD_T_LBL_SRC2 1
#endif
#ifndef ARD_T_LBL_SRC3
#define ARD_T_LBL_SRC3 2
#endif
#ifndef ARD_T_LBL_SRC4
#define ARD_T_LBL_SRC4 3
#endif
#ifndef ARD_T_LBL_DST1
#define ARD_T_LBL_DST1 4
#endif
#ifndef ARD_T_LBL_DST2
#define ARD_T_LBL_DST2 5
#endif
#ifndef ARD_T_LBL_DST3
#define ARD_T_LBL_DST3 6
#endif
#ifndef ARD_T_LBL_DST4
#define ARD_T_LBL_DST4 7
#endif
#ifndef ARD_T_PH0_SPORT
#define ARD_T_PH0_SPORT 8
#endif
#ifndef ARD_T_PH0_DPORT
#define ARD_T_PH0_DPORT 9
#endif
#ifndef ARD_T_PH0_PROTO
#define ARD_T_PH0_PROTO 10
#endif
#ifndef ARD_T_PH1
#define ARD_T_PH1 11
#endif
#ifndef ARD_T_PH2
#define ARD_T_PH2 12
#endif
#ifndef ARD_T_PH3
#define ARD_T_PH3 13
#endif
#ifndef ARD_T_BANKREG
#define ARD_T_BANKREG 14
#endif
#ifndef ARD_NUM_TABLES
#define ARD_NUM_TABLES 15
#endif

/* Per-bank registers */
#ifndef ARD_BR_CNT_DPORT
#define ARD_BR_CNT_DPORT 0
#endif
#ifndef ARD_BR_CNT_PROTO
#define ARD_BR_CNT_PROTO 1
#endif
#ifndef ARD_BR_CNT_DLABEL
#define ARD_BR_CNT_DLABEL 2
#endif
#ifndef ARD_BR_CNT_T2
#define ARD_BR_CNT_T2 3
#endif

/* Host table port */
#ifndef ARD_TBL_DATA_W
#define ARD_TBL_DATA_W 1152
#endif
#ifndef ARD_TBL_ADDR_W
#define ARD_TBL_ADDR_W 17
#endif

/* Overlay rule layout */
#ifndef ARD_OVL_RULE_W
#define ARD_OVL_RULE_W 384
#endif
#ifndef ARD_OVR_SRC_LSB
#define ARD_OVR_SRC_LSB 0
#endif
#ifndef ARD_OVR_DST_LSB
#define ARD_OVR_DST_LSB 128
#endif
#ifndef ARD_OVR_SLEN_LSB
#define ARD_OVR_SLEN_LSB 256
#endif
#ifndef ARD_OVR_SFAM_LSB
#define ARD_OVR_SFAM_LSB 264
#endif
#ifndef ARD_OVR_DLEN_LSB
#define ARD_OVR_DLEN_LSB 272
#endif
#ifndef ARD_OVR_DFAM_LSB
#define ARD_OVR_DFAM_LSB 280
#endif
#ifndef ARD_OVR_SPLO_LSB
#define ARD_OVR_SPLO_LSB 288
#endif
#ifndef ARD_OVR_SPHI_LSB
#define ARD_OVR_SPHI_LSB 304
#endif
#ifndef ARD_OVR_DPLO_LSB
#define ARD_OVR_DPLO_LSB 320
#endif
#ifndef ARD_OVR_DPHI_LSB
#define ARD_OVR_DPHI_LSB 336
#endif
#ifndef ARD_OVR_PROTO_LSB
#define ARD_OVR_PROTO_LSB 352
#endif
#ifndef ARD_OVR_PANY_LSB
#define ARD_OVR_PANY_LSB 360
#endif
#ifndef ARD_OVR_PRIO_LSB
#define ARD_OVR_PRIO_LSB 368
#endif
#ifndef ARD_OVR_ACT_LSB
#define ARD_OVR_ACT_LSB 380
#endif
#ifndef ARD_OVR_VALID_LSB
#define ARD_OVR_VALID_LSB 383
#endif

/* Flow table geometry */
#ifndef ARD_FT_TABLES
#define ARD_FT_TABLES 4
#endif
#ifndef ARD_FT_BUCKETS
#define ARD_FT_BUCKETS 1024
#endif
#ifndef ARD_FT_WAYS
#define ARD_FT_WAYS 8
#endif
#ifndef ARD_CANON_W
#define ARD_CANON_W 297
#endif

/* Flow states */
#ifndef ARD_ST_NONE
#define ARD_ST_NONE 0
#endif
#ifndef ARD_ST_SYN_SENT
#define ARD_ST_SYN_SENT 1
#endif
#ifndef ARD_ST_SYN_RECV
#define ARD_ST_SYN_RECV 2
#endif
#ifndef ARD_ST_ESTABLISHED
#define ARD_ST_ESTABLISHED 3
#endif
#ifndef ARD_ST_CLOSING
#define ARD_ST_CLOSING 4
#endif
#ifndef ARD_ST_CLOSED
#define ARD_ST_CLOSED 5
#endif
#ifndef ARD_ST_UDP_NEW
#define ARD_ST_UDP_NEW 6
#endif
#ifndef ARD_ST_UDP_REPLIED
#define ARD_ST_UDP_REPLIED 7
#endif
#ifndef ARD_ST_ICMP_NEW
#define ARD_ST_ICMP_NEW 8
#endif
#ifndef ARD_ST_ICMP_REPLIED
#define ARD_ST_ICMP_REPLIED 9
#endif
#ifndef ARD_NUM_TIMEOUTS
#define ARD_NUM_TIMEOUTS 9
#endif

/* Canonical key layout */
#ifndef ARD_CK_FAM_LSB
#define ARD_CK_FAM_LSB 0
#endif
#ifndef ARD_CK_LOADDR_LSB
#define ARD_CK_LOADDR_LSB 1
#endif
#ifndef ARD_CK_HIADDR_LSB
#define ARD_CK_HIADDR_LSB 129
#endif
#ifndef ARD_CK_LOPORT_LSB
#define ARD_CK_LOPORT_LSB 257
#endif
#ifndef ARD_CK_HIPORT_LSB
#define ARD_CK_HIPORT_LSB 273
#endif
#ifndef ARD_CK_PROTO_LSB
#define ARD_CK_PROTO_LSB 289
#endif

/* Window record layout */
#ifndef ARD_WR_END_LSB
#define ARD_WR_END_LSB 0
#endif
#ifndef ARD_WR_MAXEND_LSB
#define ARD_WR_MAXEND_LSB 32
#endif
#ifndef ARD_WR_MAXWIN_LSB
#define ARD_WR_MAXWIN_LSB 64
#endif
#ifndef ARD_WR_SCALE_LSB
#define ARD_WR_SCALE_LSB 96
#endif
#ifndef ARD_WR_UNKNOWN_LSB
#define ARD_WR_UNKNOWN_LSB 100
#endif
#ifndef ARD_WR_FIN_LSB
#define ARD_WR_FIN_LSB 101
#endif
#ifndef ARD_WR_FINACK_LSB
#define ARD_WR_FINACK_LSB 102
#endif
#ifndef ARD_WR_FINEND_LSB
#define ARD_WR_FINEND_LSB 103
#endif
#ifndef ARD_WR_W
#define ARD_WR_W 135
#endif

/* Flow entry layout */
#ifndef ARD_FE_VALID_LSB
#define ARD_FE_VALID_LSB 0
#endif
#ifndef ARD_FE_KEY_LSB
#define ARD_FE_KEY_LSB 1
#endif
#ifndef ARD_FE_STATE_LSB
#define ARD_FE_STATE_LSB 298
#endif
#ifndef ARD_FE_ORIG_LSB
#define ARD_FE_ORIG_LSB 302
#endif
#ifndef ARD_FE_HOST_LSB
#define ARD_FE_HOST_LSB 303
#endif
#ifndef ARD_FE_FMARK_LSB
#define ARD_FE_FMARK_LSB 304
#endif
#ifndef ARD_FE_RULE_LSB
#define ARD_FE_RULE_LSB 305
#endif
#ifndef ARD_FE_GEN_LSB
#define ARD_FE_GEN_LSB 318
#endif
#ifndef ARD_FE_SEEN_LSB
#define ARD_FE_SEEN_LSB 320
#endif
#ifndef ARD_FE_TMO_LSB
#define ARD_FE_TMO_LSB 352
#endif
#ifndef ARD_FE_WR0_LSB
#define ARD_FE_WR0_LSB 384
#endif
#ifndef ARD_FE_WR1_LSB
#define ARD_FE_WR1_LSB (384 + ARD_WR_W)
#endif
#ifndef ARD_FE_W
#define ARD_FE_W (384 + 2 * ARD_WR_W)
#endif

/* Verdict reasons */
#ifndef ARD_RSN_FWD_RULE
#define ARD_RSN_FWD_RULE 0
#endif
#ifndef ARD_RSN_FWD_FLOW
#define ARD_RSN_FWD_FLOW 1
#endif
#ifndef ARD_RSN_FWD_STATELESS
#define ARD_RSN_FWD_STATELESS 2
#endif
#ifndef ARD_RSN_DENY_RULE
#define ARD_RSN_DENY_RULE 3
#endif
#ifndef ARD_RSN_EXCEPTION
#define ARD_RSN_EXCEPTION 4
#endif
#ifndef ARD_RSN_NO_POLICY
#define ARD_RSN_NO_POLICY 5
#endif
#ifndef ARD_RSN_NO_ENTRY
#define ARD_RSN_NO_ENTRY 6
#endif
#ifndef ARD_RSN_OUT_OF_STATE
#define ARD_RSN_OUT_OF_STATE 7
#endif
#ifndef ARD_RSN_COLLISION
#define ARD_RSN_COLLISION 8
#endif
#ifndef ARD_RSN_OVERRUN
#define ARD_RSN_OVERRUN 9
#endif
#ifndef ARD_RSN_REVALIDATE
#define ARD_RSN_REVALIDATE 10
#endif
#ifndef ARD_RSN_DEFAULT
#define ARD_RSN_DEFAULT 11
#endif

/* Verdict word */
#ifndef ARD_VD_FWD_LSB
#define ARD_VD_FWD_LSB 0
#endif
#ifndef ARD_VD_RSN_LSB
#define ARD_VD_RSN_LSB 1
#endif
#ifndef ARD_VD_RULE_LSB
#define ARD_VD_RULE_LSB 5
#endif
#ifndef ARD_VD_STATE_LSB
#define ARD_VD_STATE_LSB 18
#endif
#ifndef ARD_VD_W
#define ARD_VD_W 22
#endif

/* Completion status */
#ifndef ARD_CS_DONE
#define ARD_CS_DONE 0
#endif
#ifndef ARD_CS_NOT_FOUND
#define ARD_CS_NOT_FOUND 1
#endif
#ifndef ARD_CS_EXISTS
#define ARD_CS_EXISTS 2
#endif
#ifndef ARD_CS_TABLE_FULL
#define ARD_CS_TABLE_FULL 3
#endif
#ifndef ARD_CS_BUSY
#define ARD_CS_BUSY 4
#endif
#ifndef ARD_CS_BAD_CMD
#define ARD_CS_BAD_CMD 5
#endif
#ifndef ARD_CS_REFUSED
#define ARD_CS_REFUSED 6
#endif

/* Host command opcodes */
#ifndef ARD_CMD_NOP
#define ARD_CMD_NOP 0
#endif
#ifndef ARD_CMD_COMMIT
#define ARD_CMD_COMMIT 1
#endif
#ifndef ARD_CMD_FLOW_INSERT
#define ARD_CMD_FLOW_INSERT 2
#endif
#ifndef ARD_CMD_FLOW_QUERY
#define ARD_CMD_FLOW_QUERY 3
#endif
#ifndef ARD_CMD_FLOW_DELETE
#define ARD_CMD_FLOW_DELETE 4
#endif
#ifndef ARD_CMD_FLOW_FLUSH
#define ARD_CMD_FLOW_FLUSH 5
#endif
#ifndef ARD_CMD_CNT_CLEAR
#define ARD_CMD_CNT_CLEAR 6
#endif

/* Statistics indices */
#ifndef ARD_STAT_N
#define ARD_STAT_N 16
#endif
#ifndef ARD_STAT_RX0
#define ARD_STAT_RX0 0
#endif
#ifndef ARD_STAT_RX1
#define ARD_STAT_RX1 1
#endif
#ifndef ARD_STAT_FWD0
#define ARD_STAT_FWD0 2
#endif
#ifndef ARD_STAT_FWD1
#define ARD_STAT_FWD1 3
#endif
#ifndef ARD_STAT_DROP0
#define ARD_STAT_DROP0 4
#endif
#ifndef ARD_STAT_DROP1
#define ARD_STAT_DROP1 5
#endif
#ifndef ARD_STAT_MACERR0
#define ARD_STAT_MACERR0 6
#endif
#ifndef ARD_STAT_MACERR1
#define ARD_STAT_MACERR1 7
#endif
#ifndef ARD_STAT_OVERRUN0
#define ARD_STAT_OVERRUN0 8
#endif
#ifndef ARD_STAT_OVERRUN1
#define ARD_STAT_OVERRUN1 9
#endif
#ifndef ARD_STAT_EXCEPTION
#define ARD_STAT_EXCEPTION 10
#endif
#ifndef ARD_STAT_COLLISION
#define ARD_STAT_COLLISION 11
#endif
#ifndef ARD_STAT_OUT_OF_STATE
#define ARD_STAT_OUT_OF_STATE 12
#endif
#ifndef ARD_STAT_LOG_DROP
#define ARD_STAT_LOG_DROP 13
#endif
#ifndef ARD_STAT_INSERT
#define ARD_STAT_INSERT 14
#endif
#ifndef ARD_STAT_REMOVE
#define ARD_STAT_REMOVE 15
#endif

#endif
