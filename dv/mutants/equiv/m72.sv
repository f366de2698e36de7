module m72_miter #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    input wire clk,
    input wire pn_mreq_live_d1,
    input wire [SLOTS-1:0] pn_mreq_slot_valid_d1,
    input wire [SLOTS-1:0] pn_mreq_slot_store_d1,
    input wire [SLOTS*(SQ_W+1)-1:0] pn_mreq_slot_tag_d1,
    input wire [SLOTS-1:0] pn_mtab_set_d1,
    input wire [SLOTS*SSID_W-1:0] pn_mtab_ssid_d1,
    input wire [1:0] pn_missue_valid,
    input wire [2*(SQ_W+1)-1:0] pn_missue_tag,
    input wire pn_msquash_valid,
    input wire [SQ_W:0] pn_msquash_tag,
    input wire pn_mflush
);

  // RESET
  reg started = 1'b0;
  wire rst_n = started;
  always @(posedge clk) started <= 1'b1;

  wire [SLOTS-1:0] kept_pn_mtrk_wait_d1;
  wire [SLOTS*(SQ_W+1)-1:0] kept_pn_mtrk_tag_d1;
  wire [SLOTS-1:0] mutant_pn_mtrk_wait_d1;
  wire [SLOTS*(SQ_W+1)-1:0] mutant_pn_mtrk_tag_d1;

  pn_mtrk #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_kept (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pn_mreq_live_d1      (pn_mreq_live_d1),
      .pn_mreq_slot_valid_d1(pn_mreq_slot_valid_d1),
      .pn_mreq_slot_store_d1(pn_mreq_slot_store_d1),
      .pn_mreq_slot_tag_d1  (pn_mreq_slot_tag_d1),
      .pn_mtab_set_d1       (pn_mtab_set_d1),
      .pn_mtab_ssid_d1      (pn_mtab_ssid_d1),
      .pn_missue_valid      (pn_missue_valid),
      .pn_missue_tag        (pn_missue_tag),
      .pn_msquash_valid     (pn_msquash_valid),
      .pn_msquash_tag       (pn_msquash_tag),
      .pn_mflush            (pn_mflush),
      .pn_mtrk_wait_d1      (kept_pn_mtrk_wait_d1),
      .pn_mtrk_tag_d1       (kept_pn_mtrk_tag_d1)
  );

  pn_mtrk_mutant #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mutant (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pn_mreq_live_d1      (pn_mreq_live_d1),
      .pn_mreq_slot_valid_d1(pn_mreq_slot_valid_d1),
      .pn_mreq_slot_store_d1(pn_mreq_slot_store_d1),
      .pn_mreq_slot_tag_d1  (pn_mreq_slot_tag_d1),
      .pn_mtab_set_d1       (pn_mtab_set_d1),
      .pn_mtab_ssid_d1      (pn_mtab_ssid_d1),
      .pn_missue_valid      (pn_missue_valid),
      .pn_missue_tag        (pn_missue_tag),
      .pn_msquash_valid     (pn_msquash_valid),
      .pn_msquash_tag       (pn_msquash_tag),
      .pn_mflush            (pn_mflush),
      .pn_mtrk_wait_d1      (mutant_pn_mtrk_wait_d1),
      .pn_mtrk_tag_d1       (mutant_pn_mtrk_tag_d1)
  );

  // OUTPUTS
  always @(*) begin
    if (rst_n) begin
      assert (kept_pn_mtrk_wait_d1 == mutant_pn_mtrk_wait_d1);
      assert (kept_pn_mtrk_tag_d1 == mutant_pn_mtrk_tag_d1);
    end
  end

  // STATE
  // The entry fields are not reset, so both copies start with the same
  // contents.
  always @(*) begin
    if (!rst_n) begin
      assume (u_kept.pn_mtrk_wrap_q == u_mutant.pn_mtrk_wrap_q);
      assume (u_kept.pn_mtrk_set_q == u_mutant.pn_mtrk_set_q);
      assume (u_kept.pn_mtrk_ssid_q == u_mutant.pn_mtrk_ssid_q);
    end else begin
      assert (u_kept.pn_mtrk_tracked_q == u_mutant.pn_mtrk_tracked_q);
      assert (u_kept.pn_mtrk_wrap_q == u_mutant.pn_mtrk_wrap_q);
      assert (u_kept.pn_mtrk_set_q == u_mutant.pn_mtrk_set_q);
      assert (u_kept.pn_mtrk_ssid_q == u_mutant.pn_mtrk_ssid_q);
      assert (u_kept.pn_mtrk_tail_q == u_mutant.pn_mtrk_tail_q);
      assert (u_kept.pn_mtrk_tail_le_q == u_mutant.pn_mtrk_tail_le_q);
    end
  end

endmodule
