// ============================================================================
// wjr_tb_safety_mgr.sv : Safety manager with grant, revoke and delay
// ============================================================================

module wjr_tb_safety_mgr
  import wjr_tb_pkg::ERROR_PRINT_LIMIT;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_req,
  output logic o_gnt,
  input  logic i_done,
  input  logic i_pass
);

  // ==========================================================================
  // Commands
  // ==========================================================================
  // grant_delay   core cycles from the request to the grant
  // revoke_after  core cycles from the grant to a revocation, 0 for none
  // release_delay core cycles from done to the grant falling
  // refuse        never grant
  int unsigned grant_delay = 8;
  int unsigned revoke_after = 0;
  int unsigned release_delay = 4;
  bit          refuse = 1'b0;

  // Record of the last run
  int unsigned grants = 0;
  int unsigned revocations = 0;
  int unsigned dones = 0;
  logic        last_pass = 1'b0;
  int unsigned errors = 0;

  typedef enum int {
    SM_IDLE,
    SM_WAIT,
    SM_GRANTED,
    SM_RELEASE,
    SM_REVOKED
  } state_e;

  initial o_gnt = 1'b0;

  state_e      state = SM_IDLE;
  int unsigned count = 0;
  bit          revoke_fresh = 1'b0;

  // ==========================================================================
  // Handshake
  // ==========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gnt <= 1'b0;
      state <= SM_IDLE;
      count <= 0;
    end else begin
      case (state)
        SM_IDLE: begin
          if (i_req && !refuse) begin
            state <= SM_WAIT;
            count <= 0;
          end
        end
        SM_WAIT: begin
          if (!i_req) begin
            state <= SM_IDLE;
          end else if (count + 1 >= grant_delay) begin
            o_gnt <= 1'b1;
            grants++;
            state <= SM_GRANTED;
            count <= 0;
          end else begin
            count <= count + 1;
          end
        end
        SM_GRANTED: begin
          if (i_done) begin
            dones++;
            last_pass = i_pass;
            state <= SM_RELEASE;
            count <= 0;
          end else if (revoke_after != 0 && count + 1 >= revoke_after) begin
            o_gnt <= 1'b0;
            revocations++;
            state        <= SM_REVOKED;
            revoke_fresh <= 1'b1;
          end else begin
            count <= count + 1;
          end
        end
        SM_RELEASE: begin
          if (count + 1 >= release_delay) o_gnt <= 1'b0;
          else count <= count + 1;
          if (!o_gnt && !i_req) state <= SM_IDLE;
        end
        // Done seen on the first edge after the grant fell was raised
        // before the design could sample the grant low, so it is the
        // normal exit.
        SM_REVOKED: begin
          revoke_fresh <= 1'b0;
          if (revoke_fresh && i_done) begin
            dones++;
            last_pass = i_pass;
            state <= SM_RELEASE;
            count <= 0;
          end else if (!i_req) begin
            state <= SM_IDLE;
          end
        end
        default: state <= SM_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Protocol checks
  // ==========================================================================
  logic req_r = 1'b0;
  logic gnt_r = 1'b0;
  logic done_r = 1'b0;
  logic pass_r = 1'b0;

  function automatic void report(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR SM: %s", message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR SM: more than %0d errors, later ones are counted but not printed",
               ERROR_PRINT_LIMIT);
    end
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_req && !req_r && gnt_r) begin
        report("request rose while the grant was high");
      end
      // A grant that rises after a grant timeout is answered with done
      // while the request is already low, until one edge after it falls
      if (i_done && !i_req && !((o_gnt || gnt_r) && state != SM_GRANTED)) begin
        report("done without a request");
      end
      if (i_pass && !i_done) begin
        report("pass without done");
      end
      if (done_r && i_done && (i_pass != pass_r)) begin
        report("pass changed while done was held");
      end
      if (done_r && !i_done && gnt_r) begin
        report("done fell while the grant was high");
      end
      if ((done_r && !i_done && i_req) || (req_r && !i_req && i_done)) begin
        report("request and done did not fall together");
      end
      if (state == SM_REVOKED && i_done && !revoke_fresh) begin
        report("done after a revocation");
      end
      if (req_r && !i_req && gnt_r && state != SM_REVOKED) begin
        report("request fell while the grant was high");
      end
    end
    req_r  <= i_req;
    gnt_r  <= o_gnt;
    done_r <= i_done;
    pass_r <= i_pass;
  end

endmodule
