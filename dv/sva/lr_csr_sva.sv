// Register file and configuration slice checks
module lr_csr_sva #(
    parameter integer NPORT = 4
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [17:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic [NPORT-1:0] fs,
    input logic [NPORT-1:0] csr_bank,
    input logic [NPORT-1:0] csr_flip,
    input logic [NPORT-1:0] csr_fbj_req,
    input logic [NPORT*3-1:0] cfg_req,
    input logic [NPORT*3-1:0] cfg_gnt,
    input logic [NPORT-1:0] p1_hit,
    input logic [NPORT-1:0] apb_hit,
    input logic [NPORT-1:0] scan_hit,
    input logic [NPORT-1:0] copy_hit,
    input logic [NPORT-1:0] copy_req,
    input logic [NPORT-1:0] pending,
    input logic [NPORT-1:0] copy_phase,
    input logic init_active_q,
    input logic tbl_write_q,
    input logic tbl_active_q,
    input logic [2:0] csr_ur_req,
    input logic csr_ur_write,
    input logic [1:0] csr_ur_port,
    input logic [15:0] csr_ur_addr,
    input logic [31:0] csr_ur_wdata,
    input logic [3:0] csr_ur_strb,
    input logic [2:0] ur_done,
    input logic asg_p1_bank,
    input logic apb_bank,
    input logic commit_fire,
    input logic [1:0] commit_port,
    input logic [NPORT-1:0] dba_first,
    input logic shadow_refused,
    input logic copy_wait,
    input logic [2*NPORT-1:0] map_bank_busy
);

  localparam integer NREQ = 3;

  // APB slave rules
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pslverr |-> prdata == 32'd0)
  else $error("errored access returned data");

  // port offsets 0x68 to 0x8C and the counter window go to other units
  wire unit_offset = (paddr[15:12] == 4'd1) && (paddr[7:2] >= 6'd26) && (paddr[7:2] <= 6'd35);

  a_register_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && !penable && !pready && pwrite && (paddr[17:16] == 2'd0) && !unit_offset |=> pready)
  else $error("register write took a wait state");

  a_register_read_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && !penable && !pready && !pwrite && (paddr[17:16] == 2'd0) && !unit_offset
                   |=> !pready ##1 pready)
  else $error("register read did not take exactly one wait state");

  // unit register bus, one request at a time
  logic ur_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ur_open_q <= 1'b0;
    end else if (ur_done != 3'd0) begin
      ur_open_q <= 1'b0;
    end else if (csr_ur_req != 3'd0) begin
      ur_open_q <= 1'b1;
    end
  end

  a_ur_req_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(csr_ur_req))
  else $error("unit request is not one-hot");

  a_ur_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ur_req != 3'd0 |-> !ur_open_q)
  else $error("unit request while another one is open");

  a_ur_req_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ur_req != 3'd0 |-> psel && penable)
  else $error("unit request outside an APB access");

  a_ur_ready_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) ur_open_q && ur_done != 3'd0 |=> pready)
  else $error("PREADY did not follow the unit answer");

  a_ur_wait_for_done :
  assert property (@(posedge clk) disable iff (!rst_n) ur_open_q || csr_ur_req != 3'd0 |-> !pready)
  else $error("PREADY before the unit answered");

  a_ur_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ur_open_q && ur_done == 3'd0 |=> $stable(
      {csr_ur_write, csr_ur_port, csr_ur_addr, csr_ur_wdata, csr_ur_strb}
  ))
  else $error("unit request fields changed before done");

  // master rules, checked so that a broken bus model is not mistaken for a slave fault
  a_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("APB master changed a transfer before PREADY");

  a_master_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(psel))
  else $error("APB access phase without a setup phase");

  genvar p;
  genvar r;
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      // one access of a slice per cycle
      a_one_grant :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cfg_gnt[p*NREQ+:NREQ]))
      else $error("port %0d slice granted twice", p);

      a_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {p1_hit[p], apb_hit[p], scan_hit[p], copy_hit[p]}
      ))
      else
        $error(
            "port %0d slice accessed twice in a cycle (pass 1 %0d, APB %0d, scan %0d, copy %0d)",
            p,
            p1_hit[p],
            apb_hit[p],
            scan_hit[p],
            copy_hit[p]
        );

      a_no_background_in_pass1 :
      assert property (@(posedge clk) disable iff (!rst_n)
                       p1_hit[p] |-> !(apb_hit[p] || scan_hit[p] || copy_hit[p]))
      else $error("port %0d background access met a pass 1 read", p);

      a_no_access_in_init :
      assert property (@(posedge clk) disable iff (!rst_n)
                       init_active_q |-> !(apb_hit[p] || scan_hit[p] || copy_hit[p]))
      else $error("port %0d slice used during initialization", p);

      // shadow protection while a commit is pending
      a_no_shadow_write_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
                       apb_hit[p] && tbl_write_q |-> !pending[p] && !tbl_active_q)
      else $error("port %0d shadow written while its commit is pending", p);

      // the copy writes the new shadow bank in the cycle after each read grant
      a_copy_write_alone :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          copy_hit[p]
      ) |-> !scan_hit[p] && !(p1_hit[p] && (asg_p1_bank != csr_bank[p])) &&
          !(apb_hit[p] && (apb_bank != csr_bank[p])))
      else $error("port %0d copy write met another access of the new shadow bank", p);

      // the copy starts only when no map of the old bank waits or replays
      a_copy_after_replay :
      assert property (@(posedge clk) disable iff (!rst_n)
                       $rose(copy_req[p]) |-> !$past(map_bank_busy[p*2+(csr_bank[p]?0 : 1)]))
      else $error("port %0d copy started while a map of the old bank was busy", p);

      a_copy_in_copy_phase :
      assert property (@(posedge clk) disable iff (!rst_n) copy_req[p] |-> copy_phase[p])
      else $error("port %0d copies outside the copy phase", p);

      // flips happen at frame starts only
      a_flip_after_fs :
      assert property (@(posedge clk) disable iff (!rst_n) csr_flip[p] |-> $past(fs[p]))
      else $error("port %0d flipped without a frame start", p);

      a_bank_with_flip :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(csr_bank[p]) |-> csr_flip[p])
      else $error("port %0d bank changed without a flip pulse", p);

      a_fbj_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) csr_fbj_req[p] |=> !csr_fbj_req[p])
      else $error("port %0d fallback-build request longer than a cycle", p);

      for (r = 0; r < NREQ; r = r + 1) begin : g_req
        a_req_held :
        assert property (@(posedge clk) disable iff (!rst_n)
                         cfg_req[p*NREQ+r] && !cfg_gnt[p*NREQ+r] |=> cfg_req[p*NREQ+r])
        else $error("port %0d requester %0d dropped its request", p, r);

        a_gnt_with_req :
        assert property (@(posedge clk) disable iff (!rst_n)
                         cfg_gnt[p*NREQ+r] |-> cfg_req[p*NREQ+r])
        else $error("port %0d requester %0d granted without a request", p, r);
      end
    end
  endgenerate

  // cover points of the test plan
  logic commit_at_fs_q;
  logic [1:0] commit_port_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_at_fs_q <= 1'b0;
      commit_port_q  <= 2'd0;
    end else begin
      commit_at_fs_q <= commit_fire && fs[commit_port];
      commit_port_q  <= commit_port;
    end
  end
  cp_commit_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) commit_at_fs_q && dba_first[commit_port_q]);
  cp_shadow_pending :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_refused);
  cp_copy_wait :
  cover property (@(posedge clk) disable iff (!rst_n) copy_wait);

endmodule

bind lr_csr lr_csr_sva #(
    .NPORT(NPORT)
) u_lr_csr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .fs(fs),
    .csr_bank(csr_bank),
    .csr_flip(csr_flip),
    .csr_fbj_req(csr_fbj_req),
    .cfg_req(cfg_req),
    .cfg_gnt(cfg_gnt),
    .p1_hit(p1_hit),
    .apb_hit(apb_hit),
    .scan_hit(scan_hit),
    .copy_hit(copy_hit),
    .copy_req(copy_req),
    .pending(pending),
    .copy_phase(copy_phase),
    .init_active_q(init_active_q),
    .tbl_write_q(tbl_write_q),
    .tbl_active_q(tbl_active_q),
    .csr_ur_req(csr_ur_req),
    .csr_ur_write(csr_ur_write),
    .csr_ur_port(csr_ur_port),
    .csr_ur_addr(csr_ur_addr),
    .csr_ur_wdata(csr_ur_wdata),
    .csr_ur_strb(csr_ur_strb),
    .ur_done({mon_ur_done, evq_ur_done, qwn_ur_done}),
    .asg_p1_bank(asg_p1_bank),
    .apb_bank(apb_bank),
    .commit_fire(commit_write_q && write_fire),
    .commit_port(reg_port_q),
    .dba_first(csr_dba_first),
    .shadow_refused(apb_setup && pwrite && ((port_hit && port_shadowed && port_pending) ||
                    (tbl_hit && !tbl_is_active && pending_pad[tbl_port]))),
    .copy_wait((apb_state_q == AS_WAIT) && !tbl_write_q && !tbl_active_q && copy_phase_pad[tbl_port_q]),
    .map_bank_busy(map_bank_busy)
);
