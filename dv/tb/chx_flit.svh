// Flit records and their packing to the port formats

typedef bit [`CHX_LINE_W-1:0] line_t;
typedef bit [511:0] line_data_t;

typedef struct {
  bit [3:0] opcode;
  bit [3:0] srcid;
  bit [7:0] txnid;
  line_t    addr;
  bit       excl;
  bit       order;
  bit       allowretry;
  bit [1:0] pcrdtype;
} req_flit_t;

typedef struct {
  bit [2:0] opcode;
  bit [7:0] tgtvec;
  bit [7:0] txnid;
  bit [3:0] fwdid;
  bit [7:0] fwdtxnid;
  line_t    addr;
} snp_flit_t;

typedef struct {
  bit [2:0] opcode;
  bit [3:0] agent;
  bit [7:0] txnid;
  bit [7:0] dbid;
  bit [2:0] state;
  bit [1:0] err;
  bit [1:0] pcrdtype;
} rsp_flit_t;

typedef struct {
  bit [2:0]   opcode;
  bit [3:0]   agent;
  bit [7:0]   txnid;
  bit [7:0]   dbid;
  bit [2:0]   state;
  bit [1:0]   err;
  bit         beat;
  bit [31:0]  be;
  bit [255:0] data;
} dat_flit_t;

function automatic bit [`CHX_REQ_W-1:0] req_pack(req_flit_t r);
  bit [`CHX_REQ_W-1:0] f = '0;
  f[`CHX_REQ_OPCODE]     = r.opcode;
  f[`CHX_REQ_SRCID]      = r.srcid;
  f[`CHX_REQ_TXNID]      = r.txnid;
  f[`CHX_REQ_ADDR]       = r.addr;
  f[`CHX_REQ_EXCL]       = r.excl;
  f[`CHX_REQ_ORDER]      = r.order;
  f[`CHX_REQ_ALLOWRETRY] = r.allowretry;
  f[`CHX_REQ_PCRDTYPE]   = r.pcrdtype;
  return f;
endfunction

function automatic req_flit_t req_unpack(bit [`CHX_REQ_W-1:0] f);
  req_flit_t r;
  r.opcode     = f[`CHX_REQ_OPCODE];
  r.srcid      = f[`CHX_REQ_SRCID];
  r.txnid      = f[`CHX_REQ_TXNID];
  r.addr       = f[`CHX_REQ_ADDR];
  r.excl       = f[`CHX_REQ_EXCL];
  r.order      = f[`CHX_REQ_ORDER];
  r.allowretry = f[`CHX_REQ_ALLOWRETRY];
  r.pcrdtype   = f[`CHX_REQ_PCRDTYPE];
  return r;
endfunction

function automatic bit [`CHX_SNP_W-1:0] snp_pack(snp_flit_t s);
  bit [`CHX_SNP_W-1:0] f = '0;
  f[`CHX_SNP_OPCODE]   = s.opcode;
  f[`CHX_SNP_TGTVEC]   = s.tgtvec;
  f[`CHX_SNP_TXNID]    = s.txnid;
  f[`CHX_SNP_FWDID]    = s.fwdid;
  f[`CHX_SNP_FWDTXNID] = s.fwdtxnid;
  f[`CHX_SNP_ADDR]     = s.addr;
  return f;
endfunction

function automatic snp_flit_t snp_unpack(bit [`CHX_SNP_W-1:0] f);
  snp_flit_t s;
  s.opcode   = f[`CHX_SNP_OPCODE];
  s.tgtvec   = f[`CHX_SNP_TGTVEC];
  s.txnid    = f[`CHX_SNP_TXNID];
  s.fwdid    = f[`CHX_SNP_FWDID];
  s.fwdtxnid = f[`CHX_SNP_FWDTXNID];
  s.addr     = f[`CHX_SNP_ADDR];
  return s;
endfunction

function automatic bit [`CHX_RSP_W-1:0] rsp_pack(rsp_flit_t r);
  bit [`CHX_RSP_W-1:0] f = '0;
  f[`CHX_RSP_OPCODE]   = r.opcode;
  f[`CHX_RSP_AGENT]    = r.agent;
  f[`CHX_RSP_TXNID]    = r.txnid;
  f[`CHX_RSP_DBID]     = r.dbid;
  f[`CHX_RSP_STATE]    = r.state;
  f[`CHX_RSP_ERR]      = r.err;
  f[`CHX_RSP_PCRDTYPE] = r.pcrdtype;
  return f;
endfunction

function automatic rsp_flit_t rsp_unpack(bit [`CHX_RSP_W-1:0] f);
  rsp_flit_t r;
  r.opcode   = f[`CHX_RSP_OPCODE];
  r.agent    = f[`CHX_RSP_AGENT];
  r.txnid    = f[`CHX_RSP_TXNID];
  r.dbid     = f[`CHX_RSP_DBID];
  r.state    = f[`CHX_RSP_STATE];
  r.err      = f[`CHX_RSP_ERR];
  r.pcrdtype = f[`CHX_RSP_PCRDTYPE];
  return r;
endfunction

function automatic bit [`CHX_DAT_W-1:0] dat_pack(dat_flit_t d);
  bit [`CHX_DAT_W-1:0] f = '0;
  f[`CHX_DAT_OPCODE] = d.opcode;
  f[`CHX_DAT_AGENT]  = d.agent;
  f[`CHX_DAT_TXNID]  = d.txnid;
  f[`CHX_DAT_DBID]   = d.dbid;
  f[`CHX_DAT_STATE]  = d.state;
  f[`CHX_DAT_ERR]    = d.err;
  f[`CHX_DAT_BEAT]   = d.beat;
  f[`CHX_DAT_BE]     = d.be;
  f[`CHX_DAT_DATA]   = d.data;
  return f;
endfunction

function automatic dat_flit_t dat_unpack(bit [`CHX_DAT_W-1:0] f);
  dat_flit_t d;
  d.opcode = f[`CHX_DAT_OPCODE];
  d.agent  = f[`CHX_DAT_AGENT];
  d.txnid  = f[`CHX_DAT_TXNID];
  d.dbid   = f[`CHX_DAT_DBID];
  d.state  = f[`CHX_DAT_STATE];
  d.err    = f[`CHX_DAT_ERR];
  d.beat   = f[`CHX_DAT_BEAT];
  d.be     = f[`CHX_DAT_BE];
  d.data   = f[`CHX_DAT_DATA];
  return d;
endfunction

// Two beats of one line transfer
function automatic void dat_split(input dat_flit_t head, input line_data_t data,
                                  input bit [63:0] mask, output dat_flit_t beats[2]);
  for (int b = 0; b < 2; b++) begin
    beats[b]      = head;
    beats[b].beat = b[0];
    beats[b].data = data[b*256+:256];
    beats[b].be   = mask[b*32+:32];
  end
endfunction

function automatic int slice_of(line_t line);
  return int'(line[`CHX_LINE_SLICE]);
endfunction

function automatic int set_of(line_t line);
  return int'(line[`CHX_LINE_SET]);
endfunction

function automatic string req_name(int op);
  case (op)
    0: return "ReadShared";
    1: return "ReadUnique";
    2: return "CleanUnique";
    3: return "ReadOnce";
    4: return "WriteBack";
    5: return "Evict";
    6: return "WriteUnique";
    default: return $sformatf("req%0d", op);
  endcase
endfunction

function automatic string snp_name(int op);
  case (op)
    0: return "SnpSharedFwd";
    1: return "SnpUniqueFwd";
    2: return "SnpOnceFwd";
    3: return "SnpInvalid";
    4: return "SnpCleanInvalid";
    5: return "SnpCleanInvSet";
    default: return $sformatf("snp%0d", op);
  endcase
endfunction

function automatic string rsp_name(int op);
  case (op)
    0: return "SnpResp";
    1: return "SnpRespFwded";
    2: return "CompAck";
    3: return "Comp";
    4: return "DBIDResp";
    5: return "CompDBIDResp";
    6: return "RetryAck";
    7: return "PCrdGrant";
    default: return $sformatf("rsp%0d", op);
  endcase
endfunction

function automatic string state_name(int st);
  case (st)
    0: return "I";
    1: return "S";
    2: return "O";
    3: return "E";
    4: return "M";
    default: return $sformatf("st%0d", st);
  endcase
endfunction

function automatic longint unsigned counter_of(line_data_t data);
  return data[63:0];
endfunction

// Byte lane of I/O agent k (0 to 3): bytes 8+8k to 15+8k
function automatic bit [63:0] lane_mask(int io);
  return 64'hff << (8 + 8 * io);
endfunction

function automatic longint unsigned lane_value(line_data_t data, int io);
  return data[(8+8*io)*8+:64];
endfunction
