// Table bank state, resident counts and the configuration path to the tables
//
// The register block hands over one operation at a time, and a single-entry
// table write is a read-modify-write of its word because the macro has no write
// mask. RAM controls come from registers, so the lookup pipeline can hold the
// bank off in the same cycle. Resident count changes are summed in one
// registered stage and added in the next, so a retire checks the count, that
// stage and the increments of its own cycle.
module kz_reconfig_ctrl
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg = KzDefaultCfg,
  localparam int unsigned WordWidth = 2 * entry_width(Cfg),
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1
) (
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  input  logic                                                  enable_i,
  input  kz_resident_delta_t [2*NumPorts-1:0]                   count_i,
  input  kz_cfg_req_t                                           cfg_req_i,
  output kz_cfg_rsp_t                                           cfg_rsp_o,
  output kz_bank_t    [        NumBanks-1:0]                    bank_o,
  output kz_bank_t    [        NumBanks-1:0]                    bank_next_o,
  output logic                                                  commit_o,
  output logic                                                  region_o,
  output epoch_t                                                current_epoch_o,
  output kz_drain_status_t [NumBanks-1:0]                       drain_o,
  output logic                                                  change_o,
  output logic        [        NumBanks-1:0]                    ram_en_o,
  output logic        [        NumBanks-1:0]                    ram_we_o,
  output logic        [        NumBanks-1:0][WordAddrWidth-1:0] ram_addr_o,
  output logic        [        NumBanks-1:0][    WordWidth-1:0] ram_wdata_o,
  input  logic        [        NumBanks-1:0][    WordWidth-1:0] ram_rdata_i,
  output logic                                                  bitmap_we_o,
  output logic        [BitmapIndexWidth-1:0]                    bitmap_word_o,
  output logic        [ BitmapWordWidth-1:0]                    bitmap_wdata_o,
  input  logic        [ BitmapWordWidth-1:0]                    bitmap_rdata_i
);

  localparam int unsigned EntryWidth = entry_width(Cfg);
  localparam int unsigned TreeLeaves = 16;
  localparam int unsigned EventBits = Cfg.BankEventBits;

  if (EventBits < 1 || EventBits > BankEventWidth) begin : g_bad_event_bits
    $fatal(1, "bank event counter of %0d bits does not fit the drain status", EventBits);
  end

  // Bank command fields in the write data
  localparam int unsigned CmdLsb = 0;
  localparam int unsigned CmdBankBit = 4;
  localparam int unsigned CmdEpochLsb = 8;
  localparam int unsigned CmdRegionBit = 12;

  // Each state is named after what the RAM port does in it
  typedef enum logic [2:0] {
    StIdle,
    StRamRead,
    StRamData,
    StRamWrite,
    StBitmapRead
  } state_e;

  state_e state_q;
  cfg_op_e op_q;
  logic sel_bank_q;
  logic upper_q;
  logic [EntryWidth-1:0] entry_q;
  kz_bank_t [NumBanks-1:0] bank_q;
  logic region_q;
  epoch_t current_epoch_q;
  logic [NumBanks-1:0] ram_en_q;
  logic [NumBanks-1:0] ram_we_q;
  logic [WordAddrWidth-1:0] ram_addr_q;
  logic [WordWidth-1:0] ram_wdata_q;
  logic bitmap_we_q;
  logic [BitmapIndexWidth-1:0] bitmap_word_q;
  logic [BitmapWordWidth-1:0] bitmap_wdata_q;
  kz_cfg_rsp_t rsp_q;

  // Bank command decode
  bank_cmd_e cmd;
  logic cmd_bank;
  epoch_t cmd_epoch;
  logic cmd_region;
  logic [NumBanks-1:0] bank_loaded;
  logic [NumBanks-1:0] retire_ok;
  logic commit_bank;
  kz_bank_t [NumBanks-1:0] cmd_bank_d;
  logic cmd_error;

  assign cmd = bank_cmd_e'(cfg_req_i.data[CmdLsb+:2]);
  assign cmd_bank = cfg_req_i.data[CmdBankBit];
  assign cmd_epoch = cfg_req_i.data[CmdEpochLsb+:EpochWidth];
  assign cmd_region = cfg_req_i.data[CmdRegionBit];

  for (genvar b = 0; b < NumBanks; b++) begin : g_loaded
    assign bank_loaded[b] = bank_q[b].state == BankLoaded;
  end

  // With both banks loaded, the command names the one to commit
  assign commit_bank = (&bank_loaded) ? cmd_bank : bank_loaded[1];

  always_comb begin
    cmd_bank_d = bank_q;
    cmd_error  = 1'b1;
    case (cmd)
      // An epoch must name one live bank, or escape lookups would be ambiguous
      BankCmdArm: begin
        if (enable_i && bank_q[cmd_bank].state == BankFree &&
            !(bank_q[!cmd_bank].state != BankFree && bank_q[!cmd_bank].epoch == cmd_epoch)) begin
          cmd_bank_d[cmd_bank].state = BankLoaded;
          cmd_bank_d[cmd_bank].epoch = cmd_epoch;
          cmd_bank_d[cmd_bank].region = cmd_region;
          cmd_error = 1'b0;
        end
      end
      BankCmdCommit: begin
        if (enable_i && |bank_loaded) begin
          for (int unsigned b = 0; b < NumBanks; b++) begin
            if (bank_q[b].state == BankCurrent) begin
              cmd_bank_d[b].state = BankDraining;
            end
          end
          cmd_bank_d[commit_bank].state = BankCurrent;
          cmd_error = 1'b0;
        end
      end
      BankCmdRetire: begin
        if (retire_ok[cmd_bank]) begin
          cmd_bank_d[cmd_bank].state = BankFree;
          cmd_error = 1'b0;
        end
      end
      default: begin
        cmd_error = 1'b1;
      end
    endcase
  end

  // Resident counts
  logic [NumBanks-1:0][ResidentWidth-1:0] inc_sum;
  logic [NumBanks-1:0][ResidentWidth-1:0] dec_sum;
  logic [NumBanks-1:0] inc_now;
  logic [NumBanks-1:0][ResidentWidth-1:0] inc_sum_q;
  logic [NumBanks-1:0][ResidentWidth-1:0] dec_sum_q;
  logic [NumBanks-1:0] moved_q;
  logic [NumBanks-1:0][ResidentWidth-1:0] resident_q;
  logic [NumBanks-1:0][EventBits-1:0] events_q;

  // Pairwise adder tree, so the sum is four adders deep and not fourteen
  function automatic logic [ResidentWidth-1:0] tree_sum(
      input logic [TreeLeaves-1:0][DeltaWidth-1:0] leaf);
    logic [TreeLeaves-1:0][ResidentWidth-1:0] level;
    for (int unsigned i = 0; i < TreeLeaves; i++) begin
      level[i] = ResidentWidth'(leaf[i]);
    end
    for (int unsigned width = TreeLeaves / 2; width > 0; width /= 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  for (genvar b = 0; b < NumBanks; b++) begin : g_sum
    logic [TreeLeaves-1:0][DeltaWidth-1:0] inc_leaf;
    logic [TreeLeaves-1:0][DeltaWidth-1:0] dec_leaf;

    always_comb begin
      inc_leaf = '0;
      dec_leaf = '0;
      for (int unsigned p = 0; p < 2 * NumPorts; p++) begin
        inc_leaf[p] = count_i[p].inc[b];
        dec_leaf[p] = count_i[p].dec[b];
      end
    end

    assign inc_sum[b] = tree_sum(inc_leaf);
    assign dec_sum[b] = tree_sum(dec_leaf);
    assign inc_now[b] = inc_leaf != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_sum_q <= '0;
      dec_sum_q <= '0;
      moved_q <= '0;
      resident_q <= '0;
      events_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        inc_sum_q[b] <= inc_sum[b];
        dec_sum_q[b] <= dec_sum[b];
        moved_q[b] <= (inc_sum[b] != '0) || (dec_sum[b] != '0);
        resident_q[b] <= resident_q[b] + inc_sum_q[b] - dec_sum_q[b];
        events_q[b] <= events_q[b] + EventBits'(moved_q[b]);
      end
    end
  end

  // A retire must also see what is still in the sum stage and what arrives now
  for (genvar b = 0; b < NumBanks; b++) begin : g_retire
    assign retire_ok[b] = bank_q[b].state == BankDraining && resident_q[b] == '0 && !moved_q[b]
        && !inc_now[b];
  end

  // Word merge for a single-entry write
  logic [ WordWidth-1:0] read_word;
  logic [ WordWidth-1:0] merged_word;
  logic [EntryWidth-1:0] read_entry;

  assign read_word = ram_rdata_i[sel_bank_q];
  assign read_entry = upper_q ? read_word[WordWidth-1:EntryWidth] : read_word[EntryWidth-1:0];
  assign merged_word = upper_q ? {entry_q, read_word[EntryWidth-1:0]}
                               : {read_word[WordWidth-1:EntryWidth], entry_q};

  // Operation sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      op_q <= CfgBankCmd;
      sel_bank_q <= 1'b0;
      upper_q <= 1'b0;
      entry_q <= '0;
      bank_q <= '0;
      ram_en_q <= '0;
      ram_we_q <= '0;
      ram_addr_q <= '0;
      ram_wdata_q <= '0;
      bitmap_we_q <= 1'b0;
      bitmap_word_q <= '0;
      bitmap_wdata_q <= '0;
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      bitmap_we_q <= 1'b0;

      case (state_q)
        StIdle: begin
          if (cfg_req_i.valid) begin
            op_q <= cfg_req_i.op;
            sel_bank_q <= cfg_req_i.bank;
            upper_q <= cfg_req_i.index[0];
            entry_q <= cfg_req_i.data[EntryWidth-1:0];
            ram_addr_q <= cfg_req_i.index[NodeWidth-1:1];

            case (cfg_req_i.op)
              CfgBankCmd: begin
                bank_q <= cmd_bank_d;
                rsp_q.done <= 1'b1;
                rsp_q.error <= cmd_error;
              end
              CfgTableWrite: begin
                if (bank_q[cfg_req_i.bank].state == BankFree) begin
                  ram_en_q[cfg_req_i.bank] <= 1'b1;
                  state_q <= StRamRead;
                end else begin
                  rsp_q.done  <= 1'b1;
                  rsp_q.error <= 1'b1;
                end
              end
              CfgTableRead: begin
                ram_en_q[cfg_req_i.bank] <= 1'b1;
                state_q <= StRamRead;
              end
              CfgBitmapWrite: begin
                bitmap_we_q <= 1'b1;
                bitmap_word_q <= cfg_req_i.index[BitmapIndexWidth-1:0];
                bitmap_wdata_q <= cfg_req_i.data;
                rsp_q.done <= 1'b1;
              end
              CfgBitmapRead: begin
                bitmap_word_q <= cfg_req_i.index[BitmapIndexWidth-1:0];
                state_q <= StBitmapRead;
              end
              default: begin
                rsp_q.done  <= 1'b1;
                rsp_q.error <= 1'b1;
              end
            endcase
          end
        end

        StRamRead: begin
          ram_en_q <= '0;
          state_q  <= StRamData;
        end

        StRamData: begin
          if (op_q == CfgTableWrite) begin
            ram_wdata_q <= merged_word;
            ram_en_q[sel_bank_q] <= 1'b1;
            ram_we_q[sel_bank_q] <= 1'b1;
            state_q <= StRamWrite;
          end else begin
            rsp_q.done <= 1'b1;
            rsp_q.data <= ApbDataWidth'(read_entry);
            state_q <= StIdle;
          end
        end

        StRamWrite: begin
          ram_en_q <= '0;
          ram_we_q <= '0;
          rsp_q.done <= 1'b1;
          state_q <= StIdle;
        end

        StBitmapRead: begin
          rsp_q.done <= 1'b1;
          rsp_q.data <= bitmap_rdata_i;
          state_q <= StIdle;
        end

        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Current bank view, registered from the next bank state
  kz_bank_t [NumBanks-1:0] bank_next;
  logic bank_cmd;
  logic region_d;
  epoch_t current_epoch_d;
  logic change_d;
  logic change_q;
  logic commit_q;

  assign bank_cmd = state_q == StIdle && cfg_req_i.valid && cfg_req_i.op == CfgBankCmd;
  assign bank_next = bank_cmd ? cmd_bank_d : bank_q;

  always_comb begin
    region_d = 1'b0;
    current_epoch_d = '0;
    change_d = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      change_d |= bank_next[b].state inside {BankLoaded, BankDraining};
      if (bank_next[b].state == BankCurrent) begin
        region_d = Cfg.DetourTable && bank_next[b].region;
        current_epoch_d = bank_next[b].epoch;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= 1'b0;
      current_epoch_q <= '0;
      change_q <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      region_q <= region_d;
      current_epoch_q <= current_epoch_d;
      change_q <= change_d;
      commit_q <= bank_cmd && cmd == BankCmdCommit && !cmd_error;
    end
  end

  // Outputs
  assign cfg_rsp_o = rsp_q;
  assign bank_o = bank_q;
  assign bank_next_o = bank_next;
  assign commit_o = commit_q;
  assign region_o = region_q;
  assign current_epoch_o = current_epoch_q;
  assign ram_en_o = ram_en_q;
  assign ram_we_o = ram_we_q;
  assign bitmap_we_o = bitmap_we_q;
  assign bitmap_word_o = bitmap_word_q;
  assign bitmap_wdata_o = bitmap_wdata_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_ram_out
    assign ram_addr_o[b]  = ram_addr_q;
    assign ram_wdata_o[b] = ram_wdata_q;
  end

  assign change_o = change_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_drain
    assign drain_o[b].resident = resident_q[b];
    assign drain_o[b].events   = BankEventWidth'(events_q[b]);
  end

  // Assertions
`ifndef SYNTHESIS
  logic outstanding_q;
  logic [NumBanks-1:0] bank_current;

  for (genvar b = 0; b < NumBanks; b++) begin : g_current
    assign bank_current[b] = bank_o[b].state == BankCurrent;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
    end else begin
      outstanding_q <= (outstanding_q && !cfg_rsp_o.done) || cfg_req_i.valid;
    end
  end

  a_req_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_req_i.valid |-> state_q == StIdle);
  a_one_op_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_req_i.valid |-> !outstanding_q || cfg_rsp_o.done);
  a_done_answers_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rsp_o.done |-> outstanding_q);
  a_ram_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ram_en_o));
  a_one_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_current));

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_assert
    a_we_with_en :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_we_o[b] |-> ram_en_o[b]);
    a_write_free_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_we_o[b] |-> bank_o[b].state == BankFree);
    a_count_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(resident_q[b]) + int'(inc_sum_q[b]) >= int'(dec_sum_q[b]));
    a_count_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(resident_q[b]) + int'(inc_sum_q[b]) - int'(dec_sum_q[b]) < (1 << ResidentWidth));
    a_retire_empty_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_q[b].state == BankDraining && bank_next[b].state == BankFree |->
        resident_q[b] == '0 && !moved_q[b] && !inc_now[b]);
    a_no_count_into_free_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      inc_now[b] |-> bank_q[b].state != BankFree);
    a_free_bank_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_o[b].state == BankFree |-> resident_q[b] == '0);
    a_epoch_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_q[b].state != BankFree && bank_next[b].state != BankFree |=> $stable(bank_q[b].epoch));
    a_event_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> events_q[b] == $past(events_q[b]) + EventBits'($past(moved_q[b])));
  end
`endif

endmodule
