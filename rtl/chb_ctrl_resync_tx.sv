// Transmit stream of pair resync: the hello, offer, commit and answers owed to one peer.
module chb_ctrl_resync_tx
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [AdapterIdW-1:0] self_id_i,

  // PER-PEER STATE
  input logic [NumAdapters-1:0] pend_i,  // peers with a message owed
  output logic pend_valid_o,
  output logic [AdapterW-1:0] pend_dest_o,
  input logic [NumAdapters-1:0] tx_hello_i,
  input logic [NumAdapters-1:0] tx_offer_i,
  input logic [NumAdapters-1:0] tx_commit_i,
  input logic [NumAdapters-1:0] fresh_i,
  input logic [NumAdapters-1:0] skip_i,
  input logic [NumAdapters-1:0][EpochW-1:0] offer_epoch_i,
  input logic [NumAdapters-1:0][EpochW-1:0] commit_epoch_i,
  input logic class_tx_i,  // class commit owed
  input logic [AdapterW-1:0] class_peer_i,
  input logic [ClassW-1:0] class_cls_i,
  input logic [EpochW-1:0] class_tag_i,
  input logic answers_valid_i,  // answers of a serve wait for this peer
  input logic [AdapterW-1:0] answers_peer_i,
  input resync_answer_t [NumClasses-1:0] answers_i,
  input logic [NumClasses-1:0] answers_mask_i,
  output logic answers_taken_o,

  // CONTROL-CELL ENGINE
  input logic rd_valid_i,
  input logic [AdapterW-1:0] rd_dest_i,
  output logic msg_valid_o,
  output logic msg_last_o,
  output ctrl_msg_t msg_o
);
  `include "chb_assert.svh"

  // PEND PICK
  logic pend_any;
  logic [AdapterW-1:0] pend_pick;
  logic pend_cand_valid_q;
  logic [AdapterW-1:0] pend_cand_q;

  chb_ctrl_pick #(
    .Width(NumAdapters)
  ) u_pend_pick (
    .req_i  (pend_i),
    .start_i('0),
    .valid_o(pend_any),
    .index_o(pend_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_cand_valid_q <= 1'b0;
      pend_cand_q <= '0;
    end else begin
      pend_cand_valid_q <= pend_any;
      pend_cand_q <= pend_pick;
    end
  end

  assign pend_valid_o = pend_cand_valid_q && pend_i[pend_cand_q];
  assign pend_dest_o  = pend_cand_q;

  // MESSAGES
  // A read of a peer takes its hello, offer, commit, class commit and answers, one
  // message a cycle.
  logic [NumClasses+3:0] out_mask_q;  // hello, offer, commit, class commit, answers
  logic [AdapterW-1:0] out_peer_q;
  logic out_active_q;
  logic [NumClasses+3:0] out_mask_new;
  int unsigned out_index;
  ctrl_msg_t out_msg;
  resync_body_t out_req;

  assign answers_taken_o = rd_valid_i && answers_valid_i && answers_peer_i == rd_dest_i;

  always_comb begin
    out_mask_new = '0;
    out_mask_new[0] = tx_hello_i[rd_dest_i];
    out_mask_new[1] = tx_offer_i[rd_dest_i];
    out_mask_new[2] = tx_commit_i[rd_dest_i];
    out_mask_new[3] = class_tx_i && class_peer_i == rd_dest_i;
    if (answers_taken_o) out_mask_new[NumClasses+3:4] = answers_mask_i;
  end

  always_comb begin
    out_index = 0;
    for (int i = NumClasses + 3; i >= 0; i--) begin
      if (out_mask_q[i]) out_index = i;
    end
    out_req = '0;
    out_msg = '0;
    out_msg.sender = self_id_i;
    if (out_index < 4) begin
      out_msg.mtype = MsgResyncReq;
      unique case (out_index)
        0: begin
          out_req.step  = StepHello;
          out_req.fresh = fresh_i[out_peer_q];
          out_req.skip  = skip_i[out_peer_q];
        end
        1: begin
          out_req.step  = StepOffer;
          out_req.epoch = offer_epoch_i[out_peer_q];
        end
        2: begin
          out_req.step  = StepCommit;
          out_req.epoch = commit_epoch_i[out_peer_q];
        end
        default: begin
          out_req.step = StepCommit;
          out_req.epoch = class_tag_i;
          out_req.single = 1'b1;
          out_msg.cls = ClassIdW'(class_cls_i);
        end
      endcase
      out_msg.body = out_req;
    end else begin
      out_msg.mtype = MsgResyncAck;
      out_msg.cls   = ClassIdW'(out_index - 4);
      out_msg.body  = answers_i[ClassW'(out_index-4)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_mask_q <= '0;
      out_peer_q <= '0;
      out_active_q <= 1'b0;
      msg_valid_o <= 1'b0;
      msg_last_o <= 1'b0;
      msg_o <= '0;
    end else begin
      msg_valid_o <= 1'b0;
      msg_last_o  <= 1'b0;
      if (rd_valid_i) begin
        out_peer_q   <= rd_dest_i;
        out_mask_q   <= out_mask_new;
        out_active_q <= (out_mask_new != '0);
        // An empty read is answered by one null message that closes the stream.
        if (out_mask_new == '0) begin
          msg_valid_o <= 1'b1;
          msg_last_o <= 1'b1;
          msg_o <= '0;
        end
      end else if (out_active_q) begin
        out_mask_q[out_index] <= 1'b0;
        msg_valid_o <= 1'b1;
        msg_last_o <= (out_mask_q & ~((NumClasses + 4)'(1) << out_index)) == '0;
        msg_o <= out_msg;
        if ((out_mask_q & ~((NumClasses + 4)'(1) << out_index)) == '0) out_active_q <= 1'b0;
      end
    end
  end

  `CHB_ASSERT(a_read_between_streams, rd_valid_i |-> !out_active_q)
  `CHB_ASSERT_KNOWN(a_rd_valid_known, rd_valid_i)

endmodule
