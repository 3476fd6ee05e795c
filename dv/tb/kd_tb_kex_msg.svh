  // +KEX_MSG on the clean test: after the window, one channel message each way, read at the far
  // end and compared with what was sent, and the channel counters of both ends. The gate-level run
  // uses it beside +TCM_TRACE, so the messages travel while the traces are being accepted.

  task automatic kex_msg_run();
    kex_start();
    kex_auto_read = '{1, 1};
    kex_reader(1);
    kex_reader(0);
    kex_frames(4);
    kex_baseline(1);
    kex_baseline(0);
    kex_send_ok(1, kex_message(1, 21, PAY_DENSE));
    kex_send_ok(0, kex_message(0, 13, PAY_STUFFED));
    fork
      kex_wait_delivered(1, 100);
      kex_wait_delivered(0, 100);
    join

    // every counter still, but one sent and one accepted at each end
    kex_frames(4);
    kex_snapshot(1);
    kex_snapshot(0);
    $display("KD-KEX A counters:%s", kex_moves_text(1));
    $display("KD-KEX B counters:%s", kex_moves_text(0));
    for (int is_a = 0; is_a < 2; is_a++)
    for (int i = 0; i < KEX_COUNTERS; i++) begin
      int want = i == KC_TX_SENT || i == KC_RX_ACCEPTED;
      kex_expect(is_a, i, want, want, "one message each way");
    end
    kex_expect_far_model(1, "one message each way");
    kex_expect_far_model(0, "one message each way");
    kex_final_checks();
  endtask
