// Protocol step of a class R message at home. The header names its tracker,
// and the message counts only when that tracker waits for it, from the node
// that was asked. Anything else is a stray. The other socket answers from
// the proxy agent at node K-1, and NoCopy is its answer to a forward or an
// owner Recall when it lost the line.
module cz_home_resp
  import cz_pkg::*;
  import cz_home_pkg::*;
#(
    parameter int unsigned K = 8,
    // Proxy home: an owner's PutE recalls its line into the bound buffer
    parameter bit PROXY = 1'b0
) (
    input  logic      i_valid,
    // Only the fields that identify a response are checked.
    // verilator lint_off UNUSEDSIGNAL
    input  cz_hdr_t   i_hdr,
    input  trk_t      i_trk,
    // verilator lint_on UNUSEDSIGNAL
    output logic      o_expected,
    output logic      o_data,
    output resp_upd_t o_upd
);

  logic       busy;
  logic       same_line;
  logic       request;
  logic       victim;
  logic       from_target;
  logic       from_owner;
  node_mask_t targets;

  logic       recalling;
  logic       from_bridge;
  logic       from_sock;

  assign busy = i_trk.state == TRK_BUSY;
  assign same_line = i_trk.req.line == i_hdr.line;
  assign request = busy && !i_trk.victim && same_line;
  assign victim = busy && i_trk.victim && same_line && i_trk.recalls != '0;
  assign recalling = victim || (request && i_trk.recall && i_trk.recalls != '0);
  assign from_bridge = i_hdr.src == cz_bridge_node(K, cz_fold2(i_hdr.line));
  assign from_sock = i_hdr.src == cz_sock_node(K);

  // Recall answers come from the nodes that the victim's record names
  assign targets = cz_agent_nodes(i_trk.seq_rec.state, i_trk.seq_rec.sharers, i_trk.seq_remote);
  assign from_target = targets[i_hdr.src] || (i_trk.seq_remote && from_sock);
  assign from_owner = i_trk.seq_rec.state == DIR_O && (i_trk.seq_remote ? from_sock : cz_ptr(
      i_trk.seq_rec.sharers, 0
  ) == i_hdr.src);

  always_comb begin
    o_expected = 1'b0;
    o_data = 1'b0;
    o_upd = '0;
    o_upd.trk = trk_idx_t'(i_hdr.trk);
    unique case (i_hdr.msg)
      MSG_UNBLOCK: begin
        o_expected = request && i_trk.wait_unblock && i_hdr.src == i_trk.req.req;
        o_upd.clear_unblock = 1'b1;
      end
      MSG_COPYBACK: begin
        o_expected = request && i_trk.wait_copyback && i_trk.req.has_buf
            && i_hdr.src == i_trk.f_dst;
        o_data = 1'b1;
        o_upd.clear_copyback = 1'b1;
        o_upd.fill = 1'b1;
        o_upd.write_back = i_hdr.dirty;
      end
      MSG_RECALLACK: begin
        o_expected = recalling && from_target;
        o_upd.recall_done = 1'b1;
        o_upd.owner_ack = i_trk.wait_owner && from_owner;
      end
      MSG_RECALLDATA: begin
        // A victim writes dirty data back. A WriteLine drops the data, a
        // WritePartial merges dirty data under its mask, and an AMO takes
        // the line as it is.
        if (i_trk.victim) begin
          o_expected = victim && from_owner && i_trk.req.has_buf && !i_trk.filling;
          o_data = 1'b1;
          o_upd.write_back = i_hdr.dirty;
        end else begin
          o_expected = recalling && from_owner && i_trk.wait_owner;
          o_data = i_trk.req.msg == MSG_AMO || (i_trk.req.msg == MSG_WRITEPARTIAL && i_hdr.dirty)
              || (PROXY && (i_trk.req.msg == MSG_PUTE || (i_trk.snoop && i_trk.req.has_buf)));
          // A proxy home keeps the dirty bit for its give-up or snoop answer
          o_upd.write_back = PROXY && i_hdr.dirty;
          o_upd.owner_data = 1'b1;
          o_upd.merge = i_trk.req.msg == MSG_WRITEPARTIAL && i_hdr.dirty;
        end
        o_upd.recall_done = 1'b1;
        o_upd.fill = o_data;
      end
      MSG_DATA: begin
        // A proxy home's snoop gets the owner's Data, and takes the line
        // from the CopyBack when one comes too
        o_expected = request && i_trk.wait_data && i_trk.req.has_buf
            && (PROXY && i_trk.snoop ? i_hdr.src == i_trk.f_dst : from_bridge);
        o_data = !(PROXY && i_trk.snoop && i_trk.f_msg == MSG_FWDGETS);
        o_upd.clear_data = 1'b1;
        o_upd.fill = 1'b1;
        o_upd.err = i_hdr.err;
      end
      MSG_NOCOPY: begin
        // An owner Recall counts as answered without data. A forward reads
        // memory for the requester instead.
        if (i_trk.victim) begin
          o_expected = victim && from_owner && i_trk.seq_remote;
          o_upd.recall_done = 1'b1;
        end else if (i_trk.recall) begin
          o_expected = recalling && from_owner && i_trk.seq_remote && i_trk.wait_owner;
          o_upd.recall_done = 1'b1;
          o_upd.owner_ack = 1'b1;
        end else begin
          o_expected = request && i_trk.fwd_open && from_sock;
        end
        o_upd.nocopy = 1'b1;
      end
      MSG_MEMWRITEACK: begin
        o_expected = busy && same_line && i_trk.wait_memack && !i_trk.send_mw && from_bridge;
        o_upd.clear_memack = 1'b1;
        o_upd.err = i_hdr.err;
      end
      default: ;
    endcase
    o_upd.valid = i_valid && o_expected;
  end

endmodule
