// Progressive re-evaluation at the first local hop: level-0 minimal packets arrive on local
// ports while the minimal global link of their group is stalled and full

localparam int AdProgLoaders = 8;
localparam int AdProgProbes = 24;
localparam int AdProgLocals = 6;

task automatic test_adaptive_progressive();
  int loader_ids[$];
  int unordered_ids[$];
  int ordered_ids[$];
  int id;
  int port;
  int switched;
  int stayed;
  header_t header;

  ad_fabric();
  cfg_ugal_bias(0);
  cfg_adaptive(1'b1);

  // Stall the minimal link, then fill it with ordered packets from the terminals, which
  // never leave the minimal path
  bfm_return_mode[AdMinLink] = RETURN_STOPPED;
  for (int n = 0; n < AdProgLoaders; n++) begin
    for (int p = 0; p < AdTerminals; p += 2) begin
      id = ad_packet(p, AdDest, 8, 1'b1);
      loader_ids.push_back(id);
      pkt_send(id);
    end
  end
  tb_wait(600);

  // Level-0 minimal packets on local ports toward the stalled link, unordered and ordered
  for (int n = 0; n < AdProgProbes; n++) begin
    port = AdFirstLocal + 2 * (n % AdProgLocals);
    id = ad_packet(port, AdDest, 4, n % 3 == 2, 0);
    if (n % 3 == 2) ordered_ids.push_back(id);
    else unordered_ids.push_back(id);
    pkt_send(id);
    tb_wait(6);
  end
  tb_wait(300);

  // Every unordered probe has left through an intermediate group at level 1 by now
  switched = 0;
  foreach (unordered_ids[i]) begin
    id = unordered_ids[i];
    if (pkt_nonminimal_out[id] && pkt_out_vc[id] % NUM_LEVELS == clamp_level(1)) switched++;
    else if (pkt_out_port[id] < 0) $display("progressive: %s has not left", pkt_text(id));
  end

  // Release the link; ordered probes then leave on it, minimal
  bfm_return_mode[AdMinLink] = RETURN_IDEAL;
  tb_drain(40_000);
  stayed = 0;
  foreach (ordered_ids[i]) begin
    id = ordered_ids[i];
    header = header_t'(pkt_header[id]);
    if (!pkt_nonminimal_out[id] && pkt_out_port[id] == AdMinLink &&
        pkt_out_vc[id] == int'(header.mclass) * NUM_LEVELS + clamp_level(1)) begin
      stayed++;
    end
  end
  foreach (loader_ids[i]) begin
    if (pkt_nonminimal_out[loader_ids[i]]) tb_fail($sformatf("ordered %s went non-minimal",
                                                             pkt_text(loader_ids[i])));
  end

  $display("progressive: %0d of %0d unordered probes switched, %0d of %0d ordered stayed",
           switched, unordered_ids.size(), stayed, ordered_ids.size());
  tb_figure("progressive_switched_fraction", real'(switched) / real'(unordered_ids.size()), ">=",
            1.0);
  if (switched != unordered_ids.size()) begin
    tb_fail($sformatf("%0d of %0d unordered probes stayed minimal on a stalled link",
                      unordered_ids.size() - switched, unordered_ids.size()));
  end
  if (stayed != ordered_ids.size()) begin
    tb_fail($sformatf("%0d of %0d ordered probes left the minimal link",
                      ordered_ids.size() - stayed, ordered_ids.size()));
  end
endtask
