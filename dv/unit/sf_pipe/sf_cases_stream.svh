// A request waiting beside a stream of snooping reads

// Four I/O agents stream ReadOnce, each to the sets of one bank, and m_snp room is there in four
// cycles of five. The round-robin pick alone can then pass over a cluster's ReadUnique at every
// turn of its agent, which the urgent request must end. We start the ReadUnique at each bank and
// phase in turn, and it must be accepted within the bound of the issue pick: DUE cycles in which
// it could issue, then at most REQ_DEPTH urgencies of 12 counted cycles. Only four cycles in five
// count here, because the ReadUnique needs an m_snp credit, and one more cycle is its buffer write.
localparam int STREAM_BOUND = (5 * (DUE + REQ_DEPTH * 12) + 3) / 4 + 2;
int stream_worst = 0;

task automatic stream_case(int bank, int phase);
  bit [11:0] keys[4][$];
  bit [11:0] waiting_key;
  longint arrived_at;
  int waited;
  int tag[4];
  snoop_period = 5;
  foreach (tag[i]) tag[i] = 0;
  waiting_key = '0;
  arrived_at = -1;
  waited = -1;
  for (int step = 0; step < 1500 && waited < 0; step++) begin
    for (int stream = 0; stream < 4; stream++) begin
      while (keys[stream].size() != 0 && requests[keys[stream][0]].issued) begin
        void'(keys[stream].pop_front());
      end
      if (keys[stream].size() < 4) begin
        keys[stream].push_back({4'(8 + stream), next_txnid[8+stream]});
        send(8 + stream, `CHX_OP_READ_ONCE, make_line(stream + 4 * (tag[stream] % 8), 40), 0, 0);
        tag[stream]++;
      end
    end
    if (step == 200 + phase) begin
      waiting_key = {4'd0, next_txnid[0]};
      send(0, `CHX_OP_READ_UNIQUE, make_line(bank + 4 * 60, 41), 0, 0);
    end
    @(negedge clk);
    if (arrived_at < 0 && step >= 200 + phase && s_req_valid
        && key_of(s_req_flit) == waiting_key) begin
      arrived_at = cycle;
    end
    if (arrived_at >= 0 && requests[waiting_key].issued) waited = int'(cycle - arrived_at);
  end
  snoop_period = 0;
  if (waited > stream_worst) stream_worst = waited;
  check(waited >= 0 && waited <= STREAM_BOUND, $sformatf(
        "ReadUnique to bank %0d beside the stream, phase %0d: accepted after %0d cycles", bank,
        phase, waited));
  drain();
endtask
