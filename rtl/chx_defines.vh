// Chuxiong-HN shared sizes, flit fields, opcodes and states

`ifndef CHX_DEFINES_VH
`define CHX_DEFINES_VH

// Full-size defaults
`define CHX_NUM_SLICES 4
`define CHX_NUM_AGENTS 12
`define CHX_NUM_CLUSTERS 8
`define CHX_NUM_SETS 1024
`define CHX_NUM_WAYS 16
`define CHX_NUM_TRK 64
`define CHX_REQ_DEPTH 16
`define CHX_RSP_DEPTH 8
`define CHX_DAT_DEPTH 8
`define CHX_AXI_RD_IDS 32
`define CHX_AXI_WR_IDS 16
`define CHX_AR_BUF_DEPTH 16
`define CHX_AW_BUF_DEPTH 4
`define CHX_W_BUF_DEPTH 8
`define CHX_RDATA_FIFO 8
`define CHX_RDQ_DEPTH 48
`define CHX_RDQ_W 6
`define CHX_WBQ_DEPTH 48
`define CHX_WBQ_W 6

// Read moved to the read queue: the entry's fields
`define CHX_MV_W 55
`define CHX_MV_LINE 33:0
`define CHX_MV_WAY 37:34
`define CHX_MV_WAY_VALID 38
`define CHX_MV_AGENT 42:39
`define CHX_MV_TXNID 50:43
`define CHX_MV_STATE 53:51
`define CHX_MV_ACK 54
`define CHX_PENDING_ROWS 6

// Tracker reserves (entries kept free for each class)
`define CHX_RSV_COPYBACK 4
`define CHX_RSV_EVICT 4
`define CHX_RSV_SCRUB 1

// Tracker classes (also the PCrdType of RetryAck and PCrdGrant)
`define CHX_CLASS_W 2
`define CHX_CLASS_GENERAL 2'd0
`define CHX_CLASS_COPYBACK 2'd1
`define CHX_CLASS_EVICT 2'd2
`define CHX_CLASS_SCRUB 2'd3

// Physical address
`define CHX_PA_W 40
`define CHX_LINE_W 34
`define CHX_OFFSET_W 6
`define CHX_SET_W 10
`define CHX_BANK_W 2
`define CHX_INDEX_W 8
`define CHX_TAG_W 22
// bit positions inside a line address (PA[39:6])
`define CHX_LINE_SLICE 1:0
`define CHX_LINE_SET 11:2
`define CHX_LINE_BANK 3:2
`define CHX_LINE_INDEX 11:4
`define CHX_LINE_TAG 33:12

// Agents
`define CHX_AGENT_W 4
`define CHX_PRES_W 8
`define CHX_OWNER_W 3
`define CHX_TXNID_W 8
`define CHX_DBID_W 8

// Request flit (s_req)
`define CHX_REQ_W 55
`define CHX_REQ_OPCODE 3:0
`define CHX_REQ_SRCID 7:4
`define CHX_REQ_TXNID 15:8
`define CHX_REQ_ADDR 49:16
`define CHX_REQ_EXCL 50
`define CHX_REQ_ORDER 51
`define CHX_REQ_ALLOWRETRY 52
`define CHX_REQ_PCRDTYPE 54:53

`define CHX_REQ_OP_W 4
`define CHX_OP_READ_SHARED 4'd0
`define CHX_OP_READ_UNIQUE 4'd1
`define CHX_OP_CLEAN_UNIQUE 4'd2
`define CHX_OP_READ_ONCE 4'd3
`define CHX_OP_WRITE_BACK 4'd4
`define CHX_OP_EVICT 4'd5
`define CHX_OP_WRITE_UNIQUE 4'd6

// Snoop flit (m_snp)
`define CHX_SNP_W 65
`define CHX_SNP_OPCODE 2:0
`define CHX_SNP_TGTVEC 10:3
`define CHX_SNP_TXNID 18:11
`define CHX_SNP_FWDID 22:19
`define CHX_SNP_FWDTXNID 30:23
`define CHX_SNP_ADDR 64:31

`define CHX_SNP_OP_W 3
`define CHX_SNP_SHARED_FWD 3'd0
`define CHX_SNP_UNIQUE_FWD 3'd1
`define CHX_SNP_ONCE_FWD 3'd2
`define CHX_SNP_INVALID 3'd3
`define CHX_SNP_CLEAN_INV 3'd4
`define CHX_SNP_CLEAN_INV_SET 3'd5

// Response flit (s_rsp lanes and m_rsp)
`define CHX_RSP_W 30
`define CHX_RSP_OPCODE 2:0
`define CHX_RSP_AGENT 6:3
`define CHX_RSP_TXNID 14:7
`define CHX_RSP_DBID 22:15
`define CHX_RSP_STATE 25:23
`define CHX_RSP_ERR 27:26
`define CHX_RSP_PCRDTYPE 29:28

`define CHX_RSP_OP_W 3
`define CHX_RSP_SNP_RESP 3'd0
`define CHX_RSP_SNP_RESP_FWDED 3'd1
`define CHX_RSP_COMP_ACK 3'd2
`define CHX_RSP_COMP 3'd3
`define CHX_RSP_DBID_RESP 3'd4
`define CHX_RSP_COMP_DBID_RESP 3'd5
`define CHX_RSP_RETRY_ACK 3'd6
`define CHX_RSP_PCRD_GRANT 3'd7

// Data flit (s_dat and m_dat)
`define CHX_DATA_W 256
`define CHX_BE_W 32
`define CHX_DAT_W 317
`define CHX_DAT_OPCODE 2:0
`define CHX_DAT_AGENT 6:3
`define CHX_DAT_TXNID 14:7
`define CHX_DAT_DBID 22:15
`define CHX_DAT_STATE 25:23
`define CHX_DAT_ERR 27:26
`define CHX_DAT_BEAT 28
`define CHX_DAT_BE 60:29
`define CHX_DAT_DATA 316:61

`define CHX_DAT_OP_W 3
`define CHX_DAT_SNP_RESP_DATA 3'd0
`define CHX_DAT_CB_WR_DATA 3'd1
`define CHX_DAT_NCB_WR_DATA 3'd2
`define CHX_DAT_CB_WR_CANCEL 3'd3
`define CHX_DAT_COMP_DATA 3'd4

// Cache line states carried in RSP_STATE and DAT_STATE
`define CHX_ST_W 3
`define CHX_ST_I 3'd0
`define CHX_ST_S 3'd1
`define CHX_ST_O 3'd2
`define CHX_ST_E 3'd3
`define CHX_ST_M 3'd4

// Response status
`define CHX_ERR_W 2
`define CHX_ERR_OK 2'd0
`define CHX_ERR_EXOK 2'd1
`define CHX_ERR_EXFAIL 2'd2
`define CHX_ERR_FAULT 2'd3

// Snoop-filter entry (35 data bits)
`define CHX_DIR_W 35
`define CHX_DIR_TAG 21:0
`define CHX_DIR_PRES 29:22
`define CHX_DIR_OWNER 32:30
`define CHX_DIR_STATE 34:33

`define CHX_DIR_ST_W 2
`define CHX_DIR_INVALID 2'd0
`define CHX_DIR_SHARED 2'd1
`define CHX_DIR_OWNED 2'd2
`define CHX_DIR_UNIQUE 2'd3

// Hsiao (42,35) codeword
`define CHX_ECC_W 7
`define CHX_CW_W 42
`define CHX_CW_DATA 34:0
`define CHX_CW_CHECK 41:35

// Set row (16 codewords, PLRU bits and their parity)
`define CHX_PLRU_W 15
`define CHX_ROW_W 688
`define CHX_ROW_ENTRIES 671:0
`define CHX_ROW_PLRU 686:672
`define CHX_ROW_PLRU_PAR 687

// Tag-RAM word: three 256-bit macros, each with a copy of its set index
`define CHX_MACRO_W 256
`define CHX_MACROS 3
`define CHX_RAM_W 768
`define CHX_RAM_M0_ROW 245:0
`define CHX_RAM_M0_SET 255:246
`define CHX_RAM_M1_ROW 501:256
`define CHX_RAM_M1_SET 511:502
`define CHX_RAM_M2_ROW 707:512
`define CHX_RAM_M2_SET 717:708
`define CHX_RAM_M2_SPARE 767:718
`define CHX_ROW_M0 245:0
`define CHX_ROW_M1 491:246
`define CHX_ROW_M2 687:492

// AXI4 manager
`define CHX_AXI_ADDR_W 40
`define CHX_ARID_W 5
`define CHX_AWID_W 4
`define CHX_AXI_LEN 8'd1
`define CHX_AXI_SIZE 3'd5
`define CHX_AXI_BURST_INCR 2'b01
`define CHX_AXI_OKAY 2'b00
`define CHX_AXI_EXOKAY 2'b01
`define CHX_AXI_SLVERR 2'b10
`define CHX_AXI_DECERR 2'b11

// APB
`define CHX_APB_ADDR_W 14
`define CHX_APB_DATA_W 32
`define CHX_APB_SLICE 13:12

// Pass kinds issued by stage I
`define CHX_PASS_W 2
`define CHX_PASS_NEW 2'd0
`define CHX_PASS_REPLAY 2'd1
`define CHX_PASS_SWEEP 2'd2
`define CHX_PASS_SCRUB 2'd3

// Stage D outcome for the pass's tracker
`define CHX_ACT_W 3
`define CHX_ACT_RUN 3'd0
`define CHX_ACT_CHAIN 3'd1
`define CHX_ACT_WAIT_WR 3'd2
`define CHX_ACT_REPLAY 3'd3
`define CHX_ACT_ERROR 3'd4
`define CHX_ACT_NONE 3'd5
`define CHX_ACT_WAIT_RD 3'd6

// Transaction plan written by stage D into the tracker entry
`define CHX_PLAN_W 39
`define CHX_PLAN_RSP_NOW 0
`define CHX_PLAN_RSP_OP 3:1
`define CHX_PLAN_STATE 6:4
`define CHX_PLAN_ERR 8:7
`define CHX_PLAN_SNP1 9
`define CHX_PLAN_SNP1_TGT 17:10
`define CHX_PLAN_SNP1_FWD 18
`define CHX_PLAN_SNP2 19
`define CHX_PLAN_SNP2_OP 22:20
`define CHX_PLAN_SNP2_TGT 30:23
`define CHX_PLAN_MEMRD 31
`define CHX_PLAN_MEMRD_NOFWD 32
`define CHX_PLAN_COMP_AFTER 33
`define CHX_PLAN_DATA_IN 34
`define CHX_PLAN_MEMWR 35
`define CHX_PLAN_COMPACK 36
`define CHX_PLAN_MON_SET 37
`define CHX_PLAN_MON_CLR 38

// snoop and AXI additions
`define CHX_OUT_CRD_W 5
`define CHX_SNP_AGE_LIMIT 32

// Quarantine table, one per core
`define CHX_QUAR_DEPTH 4

// Protocol error reasons reported with ev_proto_err_*
`define CHX_PERR_W 3
`define CHX_PERR_OPCODE 3'd0
`define CHX_PERR_STATE 3'd1
`define CHX_PERR_ERR 3'd2
`define CHX_PERR_BEAT 3'd3
`define CHX_PERR_BE 3'd4
`define CHX_PERR_UNMATCHED 3'd5

// Protocol error channel
`define CHX_PCHAN_W 2
`define CHX_PCHAN_RSP0 2'd0
`define CHX_PCHAN_RSP1 2'd1
`define CHX_PCHAN_DAT 2'd2

// Fatal fault causes (FAULT_CAUSE bits)
`define CHX_CAUSE_W 6
`define CHX_CAUSE_DIVERGE 0
`define CHX_CAUSE_PORTBUF 1
`define CHX_CAUSE_CFGPAR 2
`define CHX_CAUSE_QUAR_OVF 3
`define CHX_CAUSE_DATA_UE 4
`define CHX_CAUSE_DATA_ADDR 5

// Fault injection
`define CHX_INJ_TGT_W 2
`define CHX_INJ_ARRAY_WRITE 2'd0
`define CHX_INJ_ARRAY_READ 2'd1
`define CHX_CMP_GROUP_W 4
`define CHX_CMP_GROUPS 13
`define CHX_PIPE_BIT_W 10
`define CHX_PIPE_TRIG_W 2
`define CHX_PIPE_TRIG_CYCLE 2'd0
`define CHX_PIPE_TRIG_GRANT 2'd1
`define CHX_PIPE_TRIG_SNOOP 2'd2
`define CHX_PIPE_TRIG_ACC 2'd3

// Line-data buffer and read-data FIFO in the shell
`define CHX_DB_SPARE 1
`define CHX_DBL_W 7
`define CHX_DB_WORDS 4
`define CHX_DCHK_W 8
`define CHX_DCODE_W 288
`define CHX_DFOLD_W 12
`define CHX_RDF_W 3
`define CHX_DATH_W 61
// core output cycle of a buffer write command, counted from its beat's cycle at the port
`define CHX_DBW_LAT 2
// compared cycles from a buffer write command to the first read of that beat
`define CHX_DB_GAP 3

`endif
