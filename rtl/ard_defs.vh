// Ardabil-SPC shared definitions

`ifndef ARD_DEFS_VH
`define ARD_DEFS_VH

// Fixed latencies (cycles)
`define ARD_L                 96
`define ARD_D                 16
`define ARD_PARSE_LAST        6
`define ARD_PARSE_WINDOW      256
`define ARD_IPV6_EXT_LIMIT    192
`define ARD_IPV6_EXT_MAX      4
`define ARD_LBL_LAT           14
`define ARD_RFC_LAT           22
`define ARD_CLS_LAT           24
`define ARD_COOKIE_LAT        34
`define ARD_FTAB_IN           34
`define ARD_FTAB_DELAY        (`ARD_FTAB_IN - `ARD_CLS_LAT)
`define ARD_FLOW_LAT          10
`define ARD_SLOT_TO_VERDICT   (`ARD_FTAB_IN + `ARD_FLOW_LAT)
`define ARD_VP_LEAD           4

// Microsecond tick
`define ARD_TICK_CYCLES       450

// Stream widths
`define ARD_DATA_W            512
`define ARD_KEEP_W            64

// Slot rotation
`define ARD_SLOT_W            2
`define ARD_SLOT_PORT0        2'd0
`define ARD_SLOT_PORT1        2'd1
`define ARD_SLOT_MAINT        2'd2

// Packet sequence number and verdict ring
`define ARD_SEQ_W             7
`define ARD_RING_DEPTH        128
`define ARD_KEY_FIFO_DEPTH    8

// Address line: family bit above a 128-bit address, IPv4 left-aligned
`define ARD_ADDR_W            128
`define ARD_LINE_W            129
`define ARD_PLEN_W            8

// Exception classes
`define ARD_EXC_W             4
`define ARD_EXC_NONE          4'd0
`define ARD_EXC_MAC_ERROR     4'd1
`define ARD_EXC_L2_RUNT       4'd2
`define ARD_EXC_NON_IP        4'd3
`define ARD_EXC_IPV4_HDR      4'd4
`define ARD_EXC_IPV6_HDR      4'd5
`define ARD_EXC_IPV6_EXT      4'd6
`define ARD_EXC_L3_TRUNC      4'd7
`define ARD_EXC_L4_TRUNC      4'd8
`define ARD_EXC_TCP_HDR       4'd9
`define ARD_EXC_LATE          4'd10

// Protocol numbers
`define ARD_PROTO_ICMP        8'd1
`define ARD_PROTO_TCP         8'd6
`define ARD_PROTO_UDP         8'd17
`define ARD_PROTO_ICMPV6      8'd58

// TCP flag bits within the 8-bit flags field
`define ARD_TCP_FIN           0
`define ARD_TCP_SYN           1
`define ARD_TCP_RST           2
`define ARD_TCP_PSH           3
`define ARD_TCP_ACK           4
`define ARD_TCP_URG           5
`define ARD_TCP_ECE           6
`define ARD_TCP_CWR           7

// Key from the parser (LSB first)
`define ARD_KEY_EXC_LSB       0
`define ARD_KEY_FAM_LSB       4
`define ARD_KEY_SRC_LSB       5
`define ARD_KEY_DST_LSB       133
`define ARD_KEY_SPORT_LSB     261
`define ARD_KEY_DPORT_LSB     277
`define ARD_KEY_PROTO_LSB     293
`define ARD_KEY_FRAG_LSB      301
`define ARD_KEY_FLAGS_LSB     302
`define ARD_KEY_SEQ_LSB       310
`define ARD_KEY_ACK_LSB       342
`define ARD_KEY_WIN_LSB       374
`define ARD_KEY_WSCALE_LSB    390
`define ARD_KEY_WSOK_LSB      394
`define ARD_KEY_PAYLEN_LSB    395
`define ARD_KEY_PSEQ_LSB      411
`define ARD_KEY_MSS_LSB       418
`define ARD_KEY_MSSOK_LSB     434
`define ARD_KEY_CSUM_LSB      435
`define ARD_KEY_L4OFF_LSB     451
`define ARD_KEY_NVLAN_LSB     459
`define ARD_KEY_W             461

// Field accessors on a key vector
`define ARD_KEY_EXC(k)        k[`ARD_KEY_EXC_LSB +: `ARD_EXC_W]
`define ARD_KEY_FAM(k)        k[`ARD_KEY_FAM_LSB]
`define ARD_KEY_SRC(k)        k[`ARD_KEY_SRC_LSB +: 128]
`define ARD_KEY_DST(k)        k[`ARD_KEY_DST_LSB +: 128]
`define ARD_KEY_SPORT(k)      k[`ARD_KEY_SPORT_LSB +: 16]
`define ARD_KEY_DPORT(k)      k[`ARD_KEY_DPORT_LSB +: 16]
`define ARD_KEY_PROTO(k)      k[`ARD_KEY_PROTO_LSB +: 8]
`define ARD_KEY_FRAG(k)       k[`ARD_KEY_FRAG_LSB]
`define ARD_KEY_FLAGS(k)      k[`ARD_KEY_FLAGS_LSB +: 8]
`define ARD_KEY_SEQ(k)        k[`ARD_KEY_SEQ_LSB +: 32]
`define ARD_KEY_ACK(k)        k[`ARD_KEY_ACK_LSB +: 32]
`define ARD_KEY_WIN(k)        k[`ARD_KEY_WIN_LSB +: 16]
`define ARD_KEY_WSCALE(k)     k[`ARD_KEY_WSCALE_LSB +: 4]
`define ARD_KEY_WSOK(k)       k[`ARD_KEY_WSOK_LSB]
`define ARD_KEY_PAYLEN(k)     k[`ARD_KEY_PAYLEN_LSB +: 16]
`define ARD_KEY_PSEQ(k)       k[`ARD_KEY_PSEQ_LSB +: `ARD_SEQ_W]
`define ARD_KEY_MSS(k)        k[`ARD_KEY_MSS_LSB +: 16]
`define ARD_KEY_MSSOK(k)      k[`ARD_KEY_MSSOK_LSB]
`define ARD_KEY_CSUM(k)       k[`ARD_KEY_CSUM_LSB +: 16]
`define ARD_KEY_L4OFF(k)      k[`ARD_KEY_L4OFF_LSB +: 8]
`define ARD_KEY_NVLAN(k)      k[`ARD_KEY_NVLAN_LSB +: 2]

// Operation kinds carried by a slot
`define ARD_OP_W              3
`define ARD_OP_NONE           3'd0
`define ARD_OP_PKT            3'd1
`define ARD_OP_SCAN           3'd2
`define ARD_OP_INSERT         3'd3
`define ARD_OP_QUERY          3'd4
`define ARD_OP_DELETE         3'd5
`define ARD_OP_FLUSH          3'd6

// Slot stamps and operation (LSB first). Host flow commands put their
// key in the key field with the originator as source.
`define ARD_OPB_KIND_LSB      0
`define ARD_OPB_PORT_LSB      3
`define ARD_OPB_EPOCH_LSB     4
`define ARD_OPB_FMARK_LSB     5
`define ARD_OPB_FRULE_LSB     6
`define ARD_OPB_NOW_LSB       19
`define ARD_OPB_SCAN_LSB      51
`define ARD_OPB_HSTATE_LSB    61
`define ARD_OPB_HTMO_LSB      65
`define ARD_OPB_HRULE_LSB     97
`define ARD_OPB_KEY_LSB       110
`define ARD_OPB_W             (110 + `ARD_KEY_W)

`define ARD_OPB_KIND(o)       o[`ARD_OPB_KIND_LSB +: `ARD_OP_W]
`define ARD_OPB_PORT(o)       o[`ARD_OPB_PORT_LSB]
`define ARD_OPB_EPOCH(o)      o[`ARD_OPB_EPOCH_LSB]
`define ARD_OPB_FMARK(o)      o[`ARD_OPB_FMARK_LSB]
`define ARD_OPB_FRULE(o)      o[`ARD_OPB_FRULE_LSB +: 13]
`define ARD_OPB_NOW(o)        o[`ARD_OPB_NOW_LSB +: 32]
`define ARD_OPB_SCAN(o)       o[`ARD_OPB_SCAN_LSB +: 10]
`define ARD_OPB_HSTATE(o)     o[`ARD_OPB_HSTATE_LSB +: 4]
`define ARD_OPB_HTMO(o)       o[`ARD_OPB_HTMO_LSB +: 32]
`define ARD_OPB_HRULE(o)      o[`ARD_OPB_HRULE_LSB +: 13]
`define ARD_OPB_KEY(o)        o[`ARD_OPB_KEY_LSB +: `ARD_KEY_W]

// Rule actions
`define ARD_ACT_W             3
`define ARD_ACT_DENY          3'd0
`define ARD_ACT_ALLOW         3'd1
`define ARD_ACT_CREATE        3'd2
`define ARD_ACT_CHECK         3'd3
`define ARD_ACT_PROXY         3'd4

// Rule identifiers
`define ARD_RULE_W            13
`define ARD_RFC_RULES         4096
`define ARD_RFC_RULE_W        12
`define ARD_OVL_RULES         256
`define ARD_OVL_BASE          13'd4096
`define ARD_RULE_NONE         13'd8191
`define ARD_NUM_RULES         4352

// Classification result (LSB first)
`define ARD_CLS_MATCH_LSB     0
`define ARD_CLS_ACT_LSB       1
`define ARD_CLS_RULE_LSB      4
`define ARD_CLS_W             17

// Labels
`define ARD_LABEL_W           11
`define ARD_LBL_WAYS          9
`define ARD_LBL_BOUNDS        8
`define ARD_LBL_LEVELS        4
`define ARD_LBL_L1_NODES      1
`define ARD_LBL_L2_NODES      9
`define ARD_LBL_L3_NODES      81
`define ARD_LBL_L4_NODES      729
`define ARD_LBL_LEAF_W        12
`define ARD_LBL_NODE_W        (`ARD_LBL_BOUNDS * `ARD_LINE_W)
`define ARD_LBL_LEAF_NODE_W   (`ARD_LBL_NODE_W + `ARD_LBL_WAYS * `ARD_LBL_LEAF_W)

// RFC tables
`define ARD_EQID_W            16
`define ARD_PH0_PORT_DEPTH    65536
`define ARD_PH0_PROTO_DEPTH   4096
`define ARD_T1_DEPTH          65536
`define ARD_T2_DEPTH          131072
`define ARD_T3_DEPTH          65536
`define ARD_T3_MATCH_BIT      15
`define ARD_T3_ACT_LSB        12
`define ARD_T3_RULE_LSB       0

// Host table identifiers
`define ARD_TBL_W             4
`define ARD_T_LBL_SRC1        4'd0
`define ARD_T_LBL_SRC2        4'd1
`define ARD_T_LBL_SRC3        4'd2
`define ARD_T_LBL_SRC4        4'd3
`define ARD_T_LBL_DST1        4'd4
`define ARD_T_LBL_DST2        4'd5
`define ARD_T_LBL_DST3        4'd6
`define ARD_T_LBL_DST4        4'd7
`define ARD_T_PH0_SPORT       4'd8
`define ARD_T_PH0_DPORT       4'd9
`define ARD_T_PH0_PROTO       4'd10
`define ARD_T_PH1             4'd11
`define ARD_T_PH2             4'd12
`define ARD_T_PH3             4'd13
`define ARD_T_BANKREG         4'd14

// Per-bank registers (table ARD_T_BANKREG)
`define ARD_BR_CNT_DPORT      2'd0
`define ARD_BR_CNT_PROTO      2'd1
`define ARD_BR_CNT_DLABEL     2'd2
`define ARD_BR_CNT_T2         2'd3

// Host table port data width (widest entry is a level-4 label node)
`define ARD_TBL_DATA_W        1152
`define ARD_TBL_ADDR_W        17

// Overlay rule layout (384 bits, twelve 32-bit words)
`define ARD_OVL_RULE_W        384
`define ARD_OVR_SRC_LSB       0
`define ARD_OVR_DST_LSB       128
`define ARD_OVR_SLEN_LSB      256
`define ARD_OVR_SFAM_LSB      264
`define ARD_OVR_DLEN_LSB      272
`define ARD_OVR_DFAM_LSB      280
`define ARD_OVR_SPLO_LSB      288
`define ARD_OVR_SPHI_LSB      304
`define ARD_OVR_DPLO_LSB      320
`define ARD_OVR_DPHI_LSB      336
`define ARD_OVR_PROTO_LSB     352
`define ARD_OVR_PANY_LSB      360
`define ARD_OVR_PRIO_LSB      368
`define ARD_OVR_ACT_LSB       380
`define ARD_OVR_ACT_W         3
`define ARD_OVR_VALID_LSB     383
`define ARD_OVL_IDX_W         8

// Flow table geometry
`define ARD_FT_TABLES         4
`define ARD_FT_BUCKETS        1024
`define ARD_FT_BKT_W          10
`define ARD_FT_WAYS           8
`define ARD_FT_BEHIND         4
`define ARD_CANON_W           297

// Flow states
`define ARD_ST_W              4
`define ARD_ST_NONE           4'd0
`define ARD_ST_SYN_SENT       4'd1
`define ARD_ST_SYN_RECV       4'd2
`define ARD_ST_ESTABLISHED    4'd3
`define ARD_ST_CLOSING        4'd4
`define ARD_ST_CLOSED         4'd5
`define ARD_ST_UDP_NEW        4'd6
`define ARD_ST_UDP_REPLIED    4'd7
`define ARD_ST_ICMP_NEW       4'd8
`define ARD_ST_ICMP_REPLIED   4'd9
`define ARD_ST_PROXY_SYN_SENT 4'd10
`define ARD_NUM_TIMEOUTS      10

// Canonical key (LSB first)
`define ARD_CK_FAM_LSB        0
`define ARD_CK_LOADDR_LSB     1
`define ARD_CK_HIADDR_LSB     129
`define ARD_CK_LOPORT_LSB     257
`define ARD_CK_HIPORT_LSB     273
`define ARD_CK_PROTO_LSB      289

// Per-side TCP window record (LSB first)
`define ARD_WR_END_LSB        0
`define ARD_WR_MAXEND_LSB     32
`define ARD_WR_MAXWIN_LSB     64
`define ARD_WR_SCALE_LSB      96
`define ARD_WR_UNKNOWN_LSB    100
`define ARD_WR_FIN_LSB        101
`define ARD_WR_FINACK_LSB     102
`define ARD_WR_FINEND_LSB     103
`define ARD_WR_W              135

// Flow entry (LSB first)
`define ARD_FE_VALID_LSB      0
`define ARD_FE_KEY_LSB        1
`define ARD_FE_STATE_LSB      298
`define ARD_FE_ORIG_LSB       302
`define ARD_FE_HOST_LSB       303
`define ARD_FE_FMARK_LSB      304
`define ARD_FE_RULE_LSB       305
`define ARD_FE_GEN_LSB        318
`define ARD_FE_SEEN_LSB       320
`define ARD_FE_TMO_LSB        352
`define ARD_FE_WR0_LSB        384
`define ARD_FE_WR1_LSB        (384 + `ARD_WR_W)
`define ARD_FE_PXY_LSB        654
`define ARD_FE_DELTA_LSB      655
`define ARD_FE_MSSC_LSB       687
`define ARD_FE_CWS_LSB        689
`define ARD_FE_SENT_LSB       693
`define ARD_FE_W              725
`define ARD_FT_BUCKET_W       (`ARD_FT_WAYS * `ARD_FE_W)

// Policy generation
`define ARD_GEN_W             2

// Verdict reasons
`define ARD_RSN_W             4
`define ARD_RSN_FWD_RULE      4'd0
`define ARD_RSN_FWD_FLOW      4'd1
`define ARD_RSN_FWD_STATELESS 4'd2
`define ARD_RSN_DENY_RULE     4'd3
`define ARD_RSN_EXCEPTION     4'd4
`define ARD_RSN_NO_POLICY     4'd5
`define ARD_RSN_NO_ENTRY      4'd6
`define ARD_RSN_OUT_OF_STATE  4'd7
`define ARD_RSN_COLLISION     4'd8
`define ARD_RSN_OVERRUN       4'd9
`define ARD_RSN_REVALIDATE    4'd10
`define ARD_RSN_DEFAULT       4'd11
`define ARD_RSN_PROXY         4'd12
`define ARD_RSN_COOKIE        4'd13

// Verdict word to the ring (LSB first)
`define ARD_VD_FWD_LSB        0
`define ARD_VD_RSN_LSB        1
`define ARD_VD_RULE_LSB       5
`define ARD_VD_STATE_LSB      18
`define ARD_VD_MARK_LSB       22
`define ARD_VD_XLATE_LSB      23
`define ARD_VD_XSEL_LSB       24
`define ARD_VD_XOFF_LSB       25
`define ARD_VD_XVAL_LSB       33
`define ARD_VD_XCSUM_LSB      65
`define ARD_VD_W              81

// Cookie result of ard_cookie (LSB first)
`define ARD_CKR_COOKIE_LSB    0
`define ARD_CKR_OK_LSB        32
`define ARD_CKR_KEYED_LSB     33
`define ARD_CKR_MSS_LSB       34
`define ARD_CKR_WS_LSB        50
`define ARD_CKR_W             54

// Cookie fields (LSB first) and SipHash message
`define ARD_CK_WS_LSB         0
`define ARD_CK_MSSC_LSB       4
`define ARD_CK_KEY_LSB        6
`define ARD_CK_TIME_LSB       7
`define ARD_CK_CHECK_LSB      9
`define ARD_CK_CHECK_W        23
`define ARD_CK_WS_NONE        4'd15
`define ARD_WSCALE_MAX        4'd14
`define ARD_CK_TIME_SHIFT     26
`define ARD_CK_MSG_BYTES      43

// Response descriptor from the flow table (LSB first). Frame A goes back
// toward the trigger's sender, frame B onward in the trigger's direction.
`define ARD_DK_W              3
`define ARD_DK_NONE           3'd0
`define ARD_DK_COOKIE         3'd1
`define ARD_DK_SYN            3'd2
`define ARD_DK_RST_REPLY      3'd3
`define ARD_DK_ESTAB          3'd4
`define ARD_DK_RST_FWD        3'd5
`define ARD_DS_KIND_LSB       0
`define ARD_DS_FAM_LSB        3
`define ARD_DS_NVLAN_LSB      4
`define ARD_DS_SRC_LSB        6
`define ARD_DS_DST_LSB        134
`define ARD_DS_SPORT_LSB      262
`define ARD_DS_DPORT_LSB      278
`define ARD_DS_SEQA_LSB       294
`define ARD_DS_ACKA_LSB       326
`define ARD_DS_WINA_LSB       358
`define ARD_DS_SEQB_LSB       374
`define ARD_DS_ACKB_LSB       406
`define ARD_DS_WINB_LSB       438
`define ARD_DS_MSS_LSB        454
`define ARD_DS_WS_LSB         470
`define ARD_DS_W              474
`define ARD_DESC_DEPTH        16

// Generated-frame request from a verdict port to an output's builder
`define ARD_L2_MAX_BYTES      22
`define ARD_GR_FRAME_B_LSB    0
`define ARD_GR_DESC_LSB       1
`define ARD_GR_L2_LSB         (1 + `ARD_DS_W)
`define ARD_GR_W              (1 + `ARD_DS_W + 8 * `ARD_L2_MAX_BYTES)
`define ARD_GEN_FIFO_DEPTH    8
`define ARD_WIRE_OVERHEAD     24

// Host flow command completion status
`define ARD_CS_W              4
`define ARD_CS_DONE           4'd0
`define ARD_CS_NOT_FOUND      4'd1
`define ARD_CS_EXISTS         4'd2
`define ARD_CS_TABLE_FULL     4'd3
`define ARD_CS_BUSY           4'd4
`define ARD_CS_BAD_CMD        4'd5
`define ARD_CS_REFUSED        4'd6

// Host command opcodes
`define ARD_CMD_W             4
`define ARD_CMD_NOP           4'd0
`define ARD_CMD_COMMIT        4'd1
`define ARD_CMD_FLOW_INSERT   4'd2
`define ARD_CMD_FLOW_QUERY    4'd3
`define ARD_CMD_FLOW_DELETE   4'd4
`define ARD_CMD_FLOW_FLUSH    4'd5
`define ARD_CMD_CNT_CLEAR     4'd6

// Statistics increments from the units (index into the statistics block)
`define ARD_STAT_N            27
`define ARD_STAT_INC_W        6
`define ARD_STAT_RX0          0
`define ARD_STAT_RX1          1
`define ARD_STAT_FWD0         2
`define ARD_STAT_FWD1         3
`define ARD_STAT_DROP0        4
`define ARD_STAT_DROP1        5
`define ARD_STAT_MACERR0      6
`define ARD_STAT_MACERR1      7
`define ARD_STAT_OVERRUN0     8
`define ARD_STAT_OVERRUN1     9
`define ARD_STAT_EXCEPTION    10
`define ARD_STAT_COLLISION    11
`define ARD_STAT_OUT_OF_STATE 12
`define ARD_STAT_LOG_DROP     13
`define ARD_STAT_INSERT       14
`define ARD_STAT_REMOVE       15
`define ARD_STAT_COOKIE_SENT  16
`define ARD_STAT_COOKIE_VALID 17
`define ARD_STAT_COOKIE_BAD   18
`define ARD_STAT_PX_RST_SENT  19
`define ARD_STAT_PX_RST_SUPP  20
`define ARD_STAT_PX_ESTAB     21
`define ARD_STAT_WS_MISMATCH  22
`define ARD_STAT_GEN_SENT0    23
`define ARD_STAT_GEN_SENT1    24
`define ARD_STAT_GEN_DROP0    25
`define ARD_STAT_GEN_DROP1    26

// AXI4-Lite address width
`define ARD_AXIL_AW           12

`endif
