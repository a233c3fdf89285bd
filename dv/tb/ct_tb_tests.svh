`include "ct_test_unicast.sv"
`include "ct_test_flooding_learning.sv"
`include "ct_test_aging.sv"
`include "ct_test_vlan_filter_retag.sv"
`include "ct_test_multicast_one_full.sv"
`include "ct_test_buffer_exhaustion.sv"
`include "ct_test_mac_error_oversize.sv"
`include "ct_test_apb_errors.sv"
`include "ct_test_random_backpressure.sv"
`include "ct_test_reset_mid_traffic.sv"
`include "ct_test_random_initial_state.sv"
`include "ct_test_dr4_sid_capacity.sv"
`include "ct_test_dr5_result_in_place.sv"
`include "ct_test_dr6_latency_aligned.sv"
`include "ct_test_tx_two_contexts.sv"
`include "ct_test_target_load.sv"
`include "ct_test_learn_burst.sv"
`include "ct_test_commit_under_traffic.sv"
`include "ct_test_commit_edit_binding.sv"
`include "ct_test_learn_relocation.sv"
`include "ct_test_pcap_tshark.sv"

task automatic run_test(input string name);
  case (name)
    "unicast": test_unicast();
    "flooding_learning": test_flooding_learning();
    "aging": test_aging();
    "vlan_filter_retag": test_vlan_filter_retag();
    "multicast_one_full": test_multicast_one_full();
    "buffer_exhaustion": test_buffer_exhaustion();
    "mac_error_oversize": test_mac_error_oversize();
    "apb_errors": test_apb_errors();
    "random_backpressure": test_random_backpressure();
    "reset_mid_traffic": test_reset_mid_traffic();
    "random_initial_state": test_random_initial_state();
    "dr4_sid_capacity": test_dr4_sid_capacity();
    "dr5_result_in_place": test_dr5_result_in_place();
    "dr6_latency_aligned": test_dr6_latency_aligned();
    "tx_two_contexts": test_tx_two_contexts();
    "target_load_64": test_target_load_64();
    "target_load_1518": test_target_load_1518();
    "learn_burst": test_learn_burst();
    "commit_under_traffic": test_commit_under_traffic();
    "commit_edit_binding": test_commit_edit_binding();
    "learn_relocation": test_learn_relocation();
    "pcap_tshark": test_pcap_tshark();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask
