// one snoop at zero load: contacts as worked out by hand, then deliveries and every counter
task automatic cp_case(int part, int source, bit [63:0] mask, int contacts[$], string what);
  cfg_t next = make_cfg(MODE_CP, part);
  bn_link_model links = new();
  copy_t copies[$];
  message_t m;
  string text;

  if (mesh_cfg.mode != MODE_CP || mesh_cfg.part != part) quiet_change(next, cfg_name(next));
  plan(mesh_cfg, source, mask, copies);
  text = $sformatf("%s: source %0d, mask 0x%016h, contacts", what, source, mask);
  foreach (copies[i]) text = {text, $sformatf(" %0d", copies[i].contact)};
  $display("cp_cases: %s", text);
  if (copies.size() != contacts.size()) begin
    fail($sformatf("%s: model plans %0d copies, expected %0d", what, copies.size(), contacts.size()
         ));
  end else begin
    foreach (contacts[i]) begin
      if (copies[i].contact != contacts[i]) begin
        fail($sformatf(
             "%s: model picks contact %0d, expected %0d", what, copies[i].contact, contacts[i]));
      end
    end
  end

  clear_counters();
  wait_cycles(10);
  start_logs();
  m = make_message(CLS_SNP, source, -1, mask, 1'b0);
  send_quiet(m, what);
  stop_logs();
  check_exact(m, what);
  model_links(links);
  check_counters(links, what);
endtask

task automatic test_cp_cases();
  epoch_reset();
  if (NODES != 64) begin
    fail("cp_cases needs the 4x4x4 mesh");
    return;
  end

  // contacts that are destinations, and the source in its own mask
  cp_case(PART_QUAD, 45, mask_of('{22, 23}), '{22}, "contact that is a destination");
  cp_case(PART_QUAD, 45, mask_of('{45, 9, 12}), '{45}, "source in its own mask");
  cp_case(PART_QUAD, 45, mask_of('{45}), '{45}, "source alone in its mask");
  cp_case(PART_QUAD, 45, mask_of('{45, 22, 63}), '{22, 45, 63},
          "source in its mask with other partitions");

  // the source partition without destinations
  cp_case(PART_QUAD, 45, mask_of('{2, 3}), '{2}, "source partition without destinations");
  cp_case(PART_HALF, 45, mask_of('{2, 19, 51}), '{19}, "source half without destinations");

  // single destinations, remote and in the source partition
  cp_case(PART_QUAD, 45, mask_of('{63}), '{63}, "single remote destination");
  cp_case(PART_QUAD, 45, mask_of('{12}), '{45}, "single destination beside the source");
  cp_case(PART_ONE, 0, mask_of('{63}), '{0}, "single destination under ONE");

  // tier ties, distance ties and counts
  cp_case(PART_QUAD, 45, mask_of('{2, 3, 22, 23, 51}), '{22}, "tier tie to the nearer tier");
  cp_case(PART_QUAD, 45, mask_of('{18, 50}), '{18}, "tier tie to the lower tier");
  cp_case(PART_QUAD, 0, mask_of('{19, 22}), '{19}, "distance tie to the lower ID");
  cp_case(PART_QUAD, 0, mask_of('{58, 63, 15}), '{58}, "most destinations beat the source tier");
  cp_case(PART_HALF, 45, mask_of('{2, 3, 5, 9, 12, 22, 23, 32, 51, 63}), '{45, 22},
          "worked example under HALF");
  cp_case(PART_QUAD, 45, mask_of('{2, 3, 5, 9, 12, 22, 23, 32, 51, 63}), '{32, 22, 45, 63},
          "worked example under QUAD");
  cp_case(PART_QUAD, 0, '1, '{0, 2, 8, 10}, "broadcast from 0");
endtask
