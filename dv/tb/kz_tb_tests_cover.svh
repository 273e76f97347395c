// Directed tests for cover points that the other network tests leave open

class kz_tb_tests_cover extends kz_tb_tests_epoch;
  // Banks of the router under test as the command table of the specification leaves them
  kz_pkg::bank_state_e expected_state[2];
  int  expected_epoch[2];
  bit  expected_enable;
  int  under_test;
  bit  region;

  function new(kz_tb_env env);
    super.new(env);
  endfunction

  task run_cover(string name);
    this.name = name;
    case (name)
      "cover_bank_commands": cover_bank_commands();
      "cover_mailbox_events": cover_mailbox_events();
      default: kz_tb_pkg::tb_error($sformatf("no cover test named '%s'", name));
    endcase
  endtask

  // Bank model
  function bit accepts(kz_pkg::bank_cmd_e code, int bank, int epoch);
    case (code)
      kz_pkg::BankCmdArm:
        return expected_enable && expected_state[bank] == kz_pkg::BankFree &&
            (expected_state[1-bank] == kz_pkg::BankFree || expected_epoch[1-bank] != epoch);
      kz_pkg::BankCmdCommit:
        return expected_enable && (expected_state[0] == kz_pkg::BankLoaded ||
                                   expected_state[1] == kz_pkg::BankLoaded);
      kz_pkg::BankCmdRetire: return expected_state[bank] == kz_pkg::BankDraining;
      default: return 0;
    endcase
  endfunction

  function void apply(kz_pkg::bank_cmd_e code, int bank, int epoch);
    case (code)
      kz_pkg::BankCmdArm: begin
        expected_state[bank] = kz_pkg::BankLoaded;
        expected_epoch[bank] = epoch;
      end
      kz_pkg::BankCmdCommit: begin
        int target = bank;
        if (expected_state[bank] != kz_pkg::BankLoaded) target = 1 - bank;
        foreach (expected_state[b])
          if (expected_state[b] == kz_pkg::BankCurrent) expected_state[b] = kz_pkg::BankDraining;
        expected_state[target] = kz_pkg::BankCurrent;
      end
      kz_pkg::BankCmdRetire: expected_state[bank] = kz_pkg::BankFree;
      default: ;
    endcase
  endfunction

  // One bank command against the model, then BANK_STATUS against the model
  task send_command(kz_pkg::bank_cmd_e code, int bank, int epoch = 0);
    bit [31:0] word = 32'((int'(region) << 12) | ((epoch & 15) << 8) | ((bank & 1) << 4) | int'(code));
    bit [31:0] status;
    bit slverr;
    bit expected = accepts(code, bank, epoch);
    int i = env.index(under_test);
    env.apb[i].write(kz_pkg::RegBankCmd, word, slverr);
    if (slverr == expected)
      kz_tb_pkg::tb_error($sformatf("bank command %0d bank %0d epoch %0d at %03h: %0s, banks %0d/%0d epochs %0d/%0d enable %0b",
                                    code, bank, epoch, under_test, slverr ? "refused" : "accepted",
                                    expected_state[0], expected_state[1], expected_epoch[0],
                                    expected_epoch[1], expected_enable));
    if (!slverr) apply(code, bank, epoch);
    env.apb[i].read_checked(kz_pkg::RegBankStatus, status);
    for (int b = 0; b < 2; b++) begin
      bit wrong_state = status[16*b+:2] != expected_state[b];
      bit wrong_epoch = expected_state[b] != kz_pkg::BankFree && int'(status[16*b+4+:4]) != expected_epoch[b];
      if (wrong_state || wrong_epoch)
        kz_tb_pkg::tb_error($sformatf("BANK_STATUS %08h at %03h after command %0d bank %0d, expected bank %0d state %0d epoch %0d",
                                      status, under_test, code, bank, b, expected_state[b],
                                      expected_epoch[b]));
    end
  endtask

  // A table write at an index of the bank with the entry it holds in the current tables, so
  // that a write accepted by mistake changes no route
  task table_write(int bank, bit expect_refused);
    int i = env.index(under_test);
    int dest = address(2, 2);
    bit slverr;
    env.apb[i].write_checked(kz_pkg::RegTableAddr, 32'(((bank & 1) << 16) | dest));
    env.apb[i].write(kz_pkg::RegTableData, 32'(fw.stored_entry(env.tables, under_test, dest)), slverr);
    if (slverr != expect_refused)
      kz_tb_pkg::tb_error($sformatf("TABLE_DATA write to bank %0d at %03h %0s", bank, under_test,
                                    slverr ? "refused" : "accepted"));
  endtask

  task set_enable(bit value);
    env.apb[env.index(under_test)].write_checked(kz_pkg::RegCtrl, 32'(value));
    expected_enable = value;
  endtask

  // Event FIFO of one router, oldest first
  task read_events(int node, output bit [31:0] entries[$], output bit [31:0] status);
    int i = env.index(node);
    bit [31:0] entry;
    entries.delete();
    env.apb[i].read_checked(kz_pkg::RegEventStatus, status);
    for (int k = 0; k < int'(status[4:0]); k++) begin
      env.apb[i].read_checked(kz_pkg::RegEventData, entry);
      entries.push_back(entry);
    end
  endtask

  // Every bank command in every bank state, refused ones and those while disabled included,
  // at one router with adaptive traffic around it
  task cover_bank_commands();
    bit [31:0] entries[$];
    bit [31:0] status;
    int refusals = 0, link_ups = 0;
    int i;
    start_epoch(0, 0, -1, 0, 0);
    under_test = address(1, 1);
    i = env.index(under_test);
    region = env.tables.in_region(under_test);
    expected_state = '{kz_pkg::BankCurrent, kz_pkg::BankFree};
    expected_epoch = '{env.epoch, 0};
    expected_enable = 1;
    traffic(plusarg("load", 100));
    env.wait_cycles(300);

    // Bank 0 current, bank 1 free
    send_command(kz_pkg::BankCmdNone, 1);
    send_command(kz_pkg::BankCmdNone, 0);
    send_command(kz_pkg::BankCmdRetire, 1);
    send_command(kz_pkg::BankCmdRetire, 0);
    send_command(kz_pkg::BankCmdCommit, 1);
    send_command(kz_pkg::BankCmdCommit, 0);
    send_command(kz_pkg::BankCmdArm, 0, env.epoch + 1);
    send_command(kz_pkg::BankCmdArm, 1, env.epoch);
    table_write(0, 1);

    // Bank 1 loaded with the same tables under the next epoch
    fw.load_bank(under_test, env.apb[i], env.tables, 1, 1);
    scoreboard.add_epoch_tables(env.tables, env.epoch + 1);
    send_command(kz_pkg::BankCmdArm, 1, env.epoch + 1);
    send_command(kz_pkg::BankCmdArm, 1, env.epoch + 2);
    send_command(kz_pkg::BankCmdNone, 1);
    send_command(kz_pkg::BankCmdRetire, 1);
    table_write(1, 1);

    // A commit that names the current bank takes the only loaded one
    send_command(kz_pkg::BankCmdCommit, 0);

    // Bank 0 draining, bank 1 current
    send_command(kz_pkg::BankCmdArm, 0, env.epoch + 3);
    send_command(kz_pkg::BankCmdNone, 0);
    send_command(kz_pkg::BankCmdCommit, 0);
    send_command(kz_pkg::BankCmdCommit, 1);
    send_command(kz_pkg::BankCmdRetire, 1);
    table_write(0, 1);
    env.wait_cycles(300);

    // Quiet network: the retire finds no packet counted in bank 0
    drain_quiet(20000);
    send_command(kz_pkg::BankCmdRetire, 0);

    // Disabled: arm and commit are refused whatever the banks hold
    set_enable(0);
    env.wait_cycles(8);
    send_command(kz_pkg::BankCmdArm, 0, env.epoch + 2);
    send_command(kz_pkg::BankCmdCommit, 1);
    send_command(kz_pkg::BankCmdNone, 0);
    set_enable(1);
    env.wait_links();
    fw.load_bank(under_test, env.apb[i], env.tables, 0, 1);
    scoreboard.add_epoch_tables(env.tables, env.epoch + 2);
    send_command(kz_pkg::BankCmdArm, 0, env.epoch + 2);
    set_enable(0);
    env.wait_cycles(8);
    send_command(kz_pkg::BankCmdCommit, 0);
    send_command(kz_pkg::BankCmdRetire, 1);
    set_enable(1);
    env.wait_links();
    send_command(kz_pkg::BankCmdCommit, 0);
    send_command(kz_pkg::BankCmdRetire, 1);

    // The first refused commands are in the event FIFO behind the link-up events, and the
    // later ones overflowed it
    read_events(under_test, entries, status);
    foreach (entries[k]) begin
      if (entries[k][3:0] == kz_pkg::EventCmdError && entries[k][11:8] == 4'd7) refusals++;
      if (entries[k][3:0] == kz_pkg::EventLinkUp) link_ups++;
    end
    if (refusals == 0 || !status[8] || int'(status[4:0]) != kz_pkg::KzDefaultCfg.EventDepth)
      kz_tb_pkg::tb_error($sformatf("event FIFO at %03h: status %08h, %0d refused-command entries of %0d",
                                    under_test, status, refusals, entries.size()));
    if (link_ups < $countones(env.topo.live_mask(under_test)))
      kz_tb_pkg::tb_error($sformatf("event FIFO at %03h: %0d link-up entries, %0d links", under_test,
                                    link_ups, $countones(env.topo.live_mask(under_test))));

    // Traffic through the router with its new current bank
    traffic(plusarg("load", 100));
    env.wait_cycles(500);
    finish_epoch(20000, 0);
  endtask

  // A full receive FIFO, a refused send and pop, and an event FIFO overflow from mailbox pushes
  task cover_mailbox_events();
    int sender = address(1, 1), receiver = address(2, 1);
    int s = env.index(sender), r = env.index(receiver);
    int first = plusarg("messages", 8), second = plusarg("more_messages", 20);
    int links = 0, link_ups = 0, pushes = 0;
    bit [31:0] status, entries[$];
    bit slverr;
    start_epoch(0, 0, -1, 0, 0);
    links = $countones(env.topo.live_mask(receiver));

    // The receiver does not pop, so the messages back up into the control lanes and TX
    repeat (first) send_message(sender, receiver);
    fork
      fw.flush_tx(sender);
    join_none
    env.wait_cycles(400);
    env.apb[r].read_checked(kz_pkg::RegMboxStatus, status);
    if (int'(status[11:8]) != kz_pkg::KzDefaultCfg.MailboxDepth || !status[16])
      kz_tb_pkg::tb_error($sformatf("MBOX_STATUS %08h at %03h with %0d messages waiting, expected a full FIFO",
                                    status, receiver, first));
    env.apb[s].read_checked(kz_pkg::RegMboxStatus, status);
    if (!status[0])
      kz_tb_pkg::tb_error($sformatf("MBOX_STATUS %08h at %03h, expected TX busy behind a full path",
                                    status, sender));
    env.apb[s].write(kz_pkg::RegMboxTxCmd, 32'(receiver), slverr);
    if (!slverr) kz_tb_pkg::tb_error($sformatf("MBOX_TX_CMD at %03h accepted while TX was busy", sender));

    // Pop everything, then a second batch popped as it comes
    receive_all(receiver, 8000);
    repeat (second) send_message(sender, receiver);
    fork
      fw.flush_tx(sender);
    join_none
    receive_all(receiver, 20000);
    pushes = first + second;

    // The FIFO keeps the link-up events of the bring-up and the oldest pushes
    read_events(receiver, entries, status);
    if (!status[8] || entries.size() != kz_pkg::KzDefaultCfg.EventDepth)
      kz_tb_pkg::tb_error($sformatf("EVENT_STATUS %08h at %03h after %0d pushes, expected a full FIFO and overflow",
                                    status, receiver, pushes));
    foreach (entries[k]) begin
      bit [3:0] kind = entries[k][3:0];
      int port = int'(entries[k][11:8]);
      if (kind == kz_pkg::EventLinkUp && port inside {[1:kz_pkg::NumNetPorts]}) link_ups++;
      else if (!(kind == kz_pkg::EventMailbox && port == 7))
        kz_tb_pkg::tb_error($sformatf("event entry %08h at %03h, expected link up or mailbox",
                                      entries[k], receiver));
      if (k > 0 && 16'(entries[k][31:16] - entries[k-1][31:16]) >= 16'h8000)
        kz_tb_pkg::tb_error($sformatf("event entry %08h at %03h is stamped before %08h", entries[k],
                                      receiver, entries[k-1]));
    end
    if (link_ups != links)
      kz_tb_pkg::tb_error($sformatf("%0d link-up entries at %03h, %0d links", link_ups, receiver, links));

    // Overflow clears on a write of 1, and the empty FIFO reads 0
    env.apb[r].write_checked(kz_pkg::RegEventStatus, 32'h100);
    read_events(receiver, entries, status);
    if (status != 0)
      kz_tb_pkg::tb_error($sformatf("EVENT_STATUS %08h at %03h after the FIFO was read out", status,
                                    receiver));
    env.apb[r].read_checked(kz_pkg::RegEventData, status);
    if (status != 0) kz_tb_pkg::tb_error($sformatf("EVENT_DATA %08h at %03h with an empty FIFO", status, receiver));

    // A pop of the empty receive FIFO is refused. The drops set the error interrupt bit.
    env.apb[r].write(kz_pkg::RegMboxRxPop, 32'h1, slverr);
    if (!slverr) kz_tb_pkg::tb_error($sformatf("MBOX_RX_POP at %03h accepted with an empty FIFO", receiver));
    env.apb[r].read_checked(kz_pkg::RegIrqStatus, status);
    if (status != 32'(1 << kz_pkg::IrqError))
      kz_tb_pkg::tb_error($sformatf("IRQ_STATUS %08h at %03h, expected the error bit alone", status, receiver));
    env.apb[r].write_checked(kz_pkg::RegIrqStatus, 32'(1 << kz_pkg::IrqError));
    env.apb[r].read_checked(kz_pkg::RegIrqStatus, status);
    if (status != 0) kz_tb_pkg::tb_error($sformatf("IRQ_STATUS %08h at %03h after the clear", status, receiver));
    finish_epoch(4000, 0);
  endtask

  task receive_all(int node, int unsigned limit);
    int unsigned waited = 0;
    while (monitor.messages_missing() != 0 && waited < limit) begin
      fw.service_mailbox(node);
      env.wait_cycles(16);
      waited += 16;
    end
    if (monitor.messages_missing() != 0)
      kz_tb_pkg::tb_error($sformatf("%0d messages not received at %03h in %0d cycles",
                                    monitor.messages_missing(), node, limit));
  endtask
endclass
