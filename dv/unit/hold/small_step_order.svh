// Body of the hold_small_step_order test, included by the tb_hold dispatch
//
// A step of 0.8 turns leaves the loader walking most of a turn behind. Frame
// B is listed in a slot ahead of the loader, frame A with a smaller S follows
// it, and a second step under a turn lands 6 cycles after A's handshake, so
// A is judged before the step. The second step puts the loader just over a
// turn behind, which starts a sweep that keeps the due test. Both frames are
// due after it and A must leave first.
int unsigned     lag;
longint unsigned second_ns;

step_window = 20000;
for (int round = 0; round < 3; round++) begin
  forward_step(64'(NumSlots) * 205);
  idle(30);

  // Aim the second step 32 slots past a full turn of lag
  lag = (int'(dut.time_slot) + 1 - int'(dut.u_list.load_slot_q)) & ((NumSlots << 3) - 1);
  second_ns = 64'(NumSlots + 32 - lag) * 256;

  send(longint'(second_ns) - 12000);
  idle(20);
  send(longint'(second_ns) - 15000);
  forward_step(second_ns, 6);
  drain();
  idle(1000);
end
