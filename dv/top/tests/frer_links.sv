// Redundant delivery over lossy links

task automatic test_frer_links();
  int streams[$] = '{50, 51};
  eth_link links[PORTS];
  bit [15:0] next_number[2] = '{16'(65536 - 17), 16'd7000};
  int delivered_by_link[2][int];
  int seen_at_can[2][int];
  int duplicates = 0;
  int missing = 0;
  int both_lost = 0;
  longint start_ns;
  real sim_offset;
  $display("frer_links: two streams over links with 10%% loss and 5%% duplication, port B out for 1.25 ms and");
  $display("frer_links: port A out for 250 us inside it, longer than the 123 us reset timeout, across the wrap");
  rx_bring_up();
  rx_stream(50, 6'b000001, 30000, 16, 120);
  rx_stream(51, 6'b000010, 30000, 16, 120);
  table_commit();

  for (int p = 0; p < PORTS; p++) begin
    links[p] = new(p == 0 ? "link_a" : "link_b", seed * 7 + 32'(p) * 1013 + 5);
    links[p].delay_ns = (p == 0) ? 2000.0 : 5000.0;
    links[p].loss_probability = 0.10;
    links[p].duplicate_probability = 0.05;
    links[p].destination = u_eth.port[p];
  end

  // Alternate the containers between the streams every 25 us, so container k leaves at start_ns + 25 us x k
  start_ns = rx_linear + 20000;
  sim_offset = $realtime - real'(rx_linear);
  links[1].add_outage(sim_offset + start_ns + 20 * 25000 - 1000, sim_offset + start_ns + 70 * 25000 - 1000);
  links[0].add_outage(sim_offset + start_ns + 30 * 25000 - 1000, sim_offset + start_ns + 40 * 25000 - 1000);

  for (int k = 0; k < 100; k++) begin
    int s = k % 2;
    bit [15:0] number = next_number[s]++;
    ref_frame records[$];
    ref_container container;
    records.push_back(rx_record(s, 29'h100 + 29'(number % 4), 1'b0, 1'b0, 4'd2));
    records[0].data[0] = number[15:8];
    records[0].data[1] = number[7:0];
    wait_until_ns(start_ns + 25000 * k);
    container = rx_container(streams[s], number, rx_linear - 1000, records);
    for (int p = 0; p < PORTS; p++) begin
      eth_frame frame = new();
      frame.data = container.bytes;
      frame.express = 1'b1;
      links[p].put(frame);
      if (frame.fate != "lost" && frame.fate != "outage") delivered_by_link[s][int'(number)]++;
    end
    if (!delivered_by_link[s].exists(int'(number))) both_lost++;
  end
  wait_ns(50000);

  for (int p = 0; p < PORTS; p++) begin
    $display("frer_links: %s took %0d frames, lost %0d, %0d in outages, duplicated %0d", links[p].name,
             links[p].frames_in, links[p].lost, links[p].outage_lost, links[p].duplicated);
  end
  rx_drain(3_000_000);

  // No number reaches a channel twice, and every number one link delivered reaches it unless the model
  // finds it outside the recovery window
  for (int s = 0; s < 2; s++) begin
    int number;
    for (int i = 0; i < rx.delivered[s].size(); i++) begin
      number = {rx.delivered[s][i].data[0], rx.delivered[s][i].data[1]};
      if (seen_at_can[s].exists(number)) duplicates++;
      seen_at_can[s][number] = 1;
      if (!delivered_by_link[s].exists(number)) error($sformatf("frer_links: stream %0d number %0d delivered though both links lost it",
                                                                 streams[s], number));
    end
    if (delivered_by_link[s].first(number)) begin
      do begin
        if (!seen_at_can[s].exists(number)) missing++;
      end while (delivered_by_link[s].next(number));
    end
  end
  if (duplicates != 0) error($sformatf("frer_links: %0d numbers reached a channel twice", duplicates));
  $display("frer_links: %0d numbers lost on both links, %0d delivered by a link but not passed (model rogue verdicts %0d)",
           both_lost, missing, rx.frer_verdicts[2]);
  if (missing > rx.frer_verdicts[2]) error("frer_links: numbers delivered by a link were lost in recovery");
  // Let the reset timeout and the walker act on both streams before the counters are read
  wait_ns(200000);
  rx_wrap_up(streams, 1_000_000);
endtask
