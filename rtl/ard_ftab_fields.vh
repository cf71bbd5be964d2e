// Flow table operation fields

// Each unit reads only some of the fields
// verilator lint_off UNUSEDPARAM

// Context carried down the pipeline
localparam C_VALID = 0;
localparam C_PKT = 1;
localparam C_INS = 2;
localparam C_QRY = 3;
localparam C_DEL = 4;
localparam C_SCAN = 5;
localparam C_ACC = 6;
localparam C_PORT = 7;
localparam C_DIR = 8;
localparam C_EXC = 9;
localparam C_EXCFWD = 10;
localparam C_POLOK = 11;
localparam C_STATELESS = 12;
localparam C_TCP = 13;
localparam C_UDP = 14;
localparam C_ICMP = 15;
localparam C_CREATE = 16;
localparam C_SYN = 17;
localparam C_ACK = 18;
localparam C_RST = 19;
localparam C_FIN = 20;
localparam C_MATCH = 21;
localparam C_ACT = 22;
localparam C_BAD = 24;
localparam C_FMARK = 25;
localparam C_HTGE1 = 26;
localparam C_PSEQ = 27;
localparam C_GEN = 34;
localparam C_SC = 36;
localparam C_HSTATE = 40;
localparam C_FRULE = 44;
localparam C_RULE = 57;
localparam C_HRULE = 70;
localparam C_NOW = 83;
localparam C_SEQ = 115;
localparam C_ACKNO = 147;
localparam C_END = 179;
localparam C_HTMO = 211;
localparam C_WIN = 243;
localparam CTX_W = 259;
localparam CTX_CTRL_W = 7;

// Relations to the operations ahead, found when an operation enters
localparam R_CEQ1 = 0;
localparam R_CEQ2 = 1;
localparam R_CEQ3 = 2;
localparam R_SIDE1 = 3;
localparam R_SIDE2 = 4;
localparam R_LATE1 = 5;
localparam R_LATE2 = 6;
localparam R_LATE3 = 7;
localparam R_IDX1 = 8;
localparam R_IDX2 = 12;
localparam R_IDX3 = 16;
localparam R_IDX4 = 20;
localparam R_IDX5 = 24;
localparam R_IDX6 = 28;
localparam R_CEQ4 = 32;
localparam R_LATE4 = 33;
localparam REL_W = 34;

// verilator lint_on UNUSEDPARAM
