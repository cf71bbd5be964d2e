// SYN cookie checker

`include "ard_defs.vh"

// The checker reads single fields of wide words, so unused bits are expected
// verilator lint_off UNUSEDSIGNAL

module ard_cookie_chk (
    input logic                  aclk,
    input logic                  aresetn,
    input logic                  op_valid,
    input logic [`ARD_OPB_W-1:0] op_data,
    input logic                  key_apply,
    input logic [         127:0] key_data,
    input logic [          63:0] mss_class,
    input logic [           2:0] key_status,
    input logic                  ck_valid,
    input logic [`ARD_CKR_W-1:0] ck_data
);

  localparam int LAT = `ARD_COOKIE_LAT;
  localparam int STEP_LSB = `ARD_CK_TIME_SHIFT;

  // Key slots as the applies leave them
  logic [1:0] expect_valid;
  logic       expect_current;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      expect_valid   <= 2'b00;
      expect_current <= 1'b0;
    end else if (key_apply) begin
      if (expect_valid == 2'b00) begin
        expect_valid[0] <= 1'b1;
        expect_current  <= 1'b0;
      end else begin
        expect_valid[!expect_current] <= 1'b1;
        expect_current <= !expect_current;
      end
    end
  end

  // Entry k holds the slot cycle of k cycles ago
  logic                  valid_history [1:LAT];
  logic [`ARD_KEY_W-1:0] key_history   [1:LAT];
  logic [          31:0] now_history   [1:LAT];
  logic [           2:0] status_history[1:LAT];
  logic [          63:0] class_history [1:LAT];

  // Clear the valid bits in reset, so that a result left by a short reset is caught
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      for (int stage = 1; stage <= LAT; stage++) valid_history[stage] <= 1'b0;
    end else begin
      valid_history[1] <= op_valid;
      for (int stage = 2; stage <= LAT; stage++) valid_history[stage] <= valid_history[stage-1];
    end
  end

  always_ff @(posedge aclk) begin
    key_history[1]    <= `ARD_OPB_KEY(op_data);
    now_history[1]    <= `ARD_OPB_NOW(op_data);
    status_history[1] <= key_status;
    class_history[1]  <= mss_class;
    for (int stage = 2; stage <= LAT; stage++) begin
      key_history[stage]    <= key_history[stage-1];
      now_history[stage]    <= now_history[stage-1];
      status_history[stage] <= status_history[stage-1];
      class_history[stage]  <= class_history[stage-1];
    end
  end

  // Fields of the result and of its operation
  logic [`ARD_KEY_W-1:0] op_key;
  logic [           7:0] flags;
  logic                  syn_mode;
  logic [          31:0] cookie;
  logic                  ok;
  logic                  keyed;
  logic [          15:0] mss;
  logic [           3:0] ws;
  logic [           1:0] mssc;
  logic                  cookie_slot;
  logic [           2:0] slot_status;
  logic [          63:0] slot_class;

  assign op_key = key_history[LAT];
  assign flags = `ARD_KEY_FLAGS(op_key);
  assign syn_mode = flags[`ARD_TCP_SYN] && !flags[`ARD_TCP_ACK];
  assign cookie = ck_data[`ARD_CKR_COOKIE_LSB+:32];
  assign ok = ck_data[`ARD_CKR_OK_LSB];
  assign keyed = ck_data[`ARD_CKR_KEYED_LSB];
  assign mss = ck_data[`ARD_CKR_MSS_LSB+:16];
  assign ws = ck_data[`ARD_CKR_WS_LSB+:4];
  assign mssc = cookie[`ARD_CK_MSSC_LSB+:2];
  assign cookie_slot = cookie[`ARD_CK_KEY_LSB];
  assign slot_status = status_history[LAT];
  assign slot_class = class_history[LAT];

  // Key status follows the applies
  a_status :
  assert property (@(posedge aclk) !aresetn || key_status == {expect_current, expect_valid})
  else
    $error(
        "ard_cookie: key status %b, expected %b after the applies",
        key_status,
        {
          expect_current, expect_valid
        }
    );

  // Fixed latency
  a_latency :
  assert property (@(posedge aclk) !aresetn || ck_valid == valid_history[LAT])
  else
    $error(
        "ard_cookie: ck_valid %0b, op_valid %0b %0d cycles before",
        ck_valid,
        valid_history[LAT],
        LAT
    );

  // KEYED is the key status of the slot cycle
  a_keyed :
  assert property (@(posedge aclk) !aresetn || !ck_valid || keyed == (slot_status[1:0] != 2'b00))
  else $error("ard_cookie: KEYED %0b with key status %b at the slot", keyed, slot_status);

  // OK only for an ACK whose named slot held a key
  a_ok_keyed :
  assert property (@(posedge aclk) !aresetn || !ck_valid || !ok ||
                   (!syn_mode && slot_status[{1'b0, cookie_slot}]))
  else $error("ard_cookie: OK without a key in slot %0d or for a SYN", cookie_slot);

  // An ACK reports its cookie, ACK - 1
  a_ack_cookie :
  assert property (@(posedge aclk) !aresetn || !ck_valid || syn_mode || cookie ==
  `ARD_KEY_ACK(op_key)
  - 32'd1)
  else $error("ard_cookie: cookie %h for an ACK of %h", cookie, `ARD_KEY_ACK(op_key));

  // A SYN's cookie names the current key and step
  a_syn_fields :
  assert property (@(posedge aclk) !aresetn || !ck_valid || !syn_mode ||
                   (cookie_slot == slot_status[2] &&
                    cookie[`ARD_CK_TIME_LSB+:2] == now_history[LAT][STEP_LSB+:2]))
  else $error("ard_cookie: SYN cookie %h names another key or step", cookie);

  // MSS and window scale come from the cookie
  a_mss :
  assert property (@(posedge aclk) !aresetn || !ck_valid || mss == slot_class[16*mssc+:16])
  else $error("ard_cookie: MSS %0d for class %0d", mss, mssc);

  a_ws :
  assert property (@(posedge aclk) !aresetn || !ck_valid || ws == cookie[`ARD_CK_WS_LSB+:4])
  else $error("ard_cookie: WS %0d differs from the cookie %h", ws, cookie);

  // Coverage
  c_ok :
  cover property (@(posedge aclk) aresetn && ck_valid && ok);

  c_ok_previous_key :
  cover property (@(posedge aclk) aresetn && ck_valid && ok && cookie_slot != slot_status[2]);

  c_both_keys :
  cover property (@(posedge aclk) aresetn && key_status[1:0] == 2'b11);

endmodule
