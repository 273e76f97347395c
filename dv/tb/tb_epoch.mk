# Network tests of epoch changes, control messages and the local interface

# CI: 4x4x1 on the three builds
$(eval $(call net_test,epoch_switch,2d,41,+test=epoch_switch))
$(eval $(call net_test,epoch_second_fault,2d,42,+test=epoch_second_fault))
$(eval $(call net_test,epoch_root_fault,2d,43,+test=epoch_root_fault))
$(eval $(call net_test,epoch_overlap,2d,44,+test=epoch_overlap))
$(eval $(call net_test,epoch_throttle,2d,45,+test=epoch_throttle))
$(eval $(call net_test,control_messages,2d,46,+test=control_messages))
$(eval $(call net_test,irq_service,2d,47,+test=irq_service))
$(eval $(call net_test,reinject_load,2d,48,+test=reinject_load))
$(eval $(call net_test,region_one_flit,2d,49,+test=region_one_flit))
$(eval $(call net_test,stale_arm_after_reset,2d,50,+test=stale_arm_after_reset))
$(eval $(call net_test,unbound_head_at_rejoin,2d,51,+test=unbound_head_at_rejoin))
$(eval $(call net_test,reset_between_drain_reads,2d,52,+test=reset_between_drain_reads))
$(eval $(call net_test,retire_same_cycle_as_head,2d,53,+test=retire_same_cycle_as_head))
$(eval $(call net_test,arm_while_head_waits_for_route,2d,54,+test=arm_while_head_waits_for_route))
$(eval $(call net_test,two_epoch_ring,2d,55,+test=two_epoch_ring))
$(eval $(call net_test,link_drop_during_drain,2d,56,+test=link_drop_during_drain))
$(eval $(call net_test,commit_while_recovering_head_waits,2d,57,+test=commit_while_recovering_head_waits))
$(eval $(call net_test,nodetour_epoch_switch,nodetour,58,+test=epoch_switch))
$(eval $(call net_test,nodetour_epoch_second_fault,nodetour,59,+test=epoch_second_fault))
$(eval $(call net_test,nodetour_two_epoch_ring,nodetour,60,+test=two_epoch_ring))
$(eval $(call net_test,norelay_epoch_switch,norelay,61,+test=epoch_switch))
$(eval $(call net_test,norelay_control_messages,norelay,62,+test=control_messages))
$(eval $(call net_test,norelay_epoch_second_fault,norelay,63,+test=epoch_second_fault))
$(eval $(call net_test,norelay_stale_arm_after_reset,norelay,64,+test=stale_arm_after_reset))
$(eval $(call net_test,norelay_retire_same_cycle_as_head,norelay,65,+test=retire_same_cycle_as_head))
$(eval $(call net_test,norelay_irq_service,norelay,66,+test=irq_service))

NET_TESTS_EPOCH := epoch_switch epoch_second_fault epoch_root_fault epoch_overlap epoch_throttle \
  control_messages irq_service reinject_load region_one_flit stale_arm_after_reset \
  unbound_head_at_rejoin reset_between_drain_reads retire_same_cycle_as_head \
  arm_while_head_waits_for_route two_epoch_ring link_drop_during_drain \
  commit_while_recovering_head_waits nodetour_epoch_switch nodetour_epoch_second_fault \
  nodetour_two_epoch_ring norelay_epoch_switch norelay_control_messages \
  norelay_epoch_second_fault norelay_stale_arm_after_reset norelay_retire_same_cycle_as_head \
  norelay_irq_service

# Longer runs: 4x4x4 and heavier loads
$(eval $(call net_test,epoch_switch_3d,3d,71,+test=epoch_switch +max_cycles=200000))
$(eval $(call net_test,epoch_second_fault_3d,3d,72,+test=epoch_second_fault +max_cycles=300000))
$(eval $(call net_test,epoch_root_fault_3d,3d,73,+test=epoch_root_fault +max_cycles=300000))
$(eval $(call net_test,control_messages_3d,3d,74,+test=control_messages +max_cycles=200000))
$(eval $(call net_test,reinject_load_3d,3d,75,+test=reinject_load +load=400 +max_cycles=300000))
$(eval $(call net_test,two_epoch_ring_3d,3d,76,+test=two_epoch_ring +max_cycles=300000))
$(eval $(call net_test,epoch_throttle_3d,3d,77,+test=epoch_throttle +max_cycles=200000))
$(eval $(call net_test,stale_arm_after_reset_3d,3d,78,+test=stale_arm_after_reset +max_cycles=400000))
$(eval $(call net_test,reinject_load_heavy,2d,79,+test=reinject_load +load=700 +threshold=1 +cycles=5000))
$(eval $(call net_test,norelay_control_messages_long,norelay,80,+test=control_messages +messages=200 +rate_messages=64))

NET_TESTS_EPOCH_LONG := epoch_switch_3d epoch_second_fault_3d epoch_root_fault_3d \
  control_messages_3d reinject_load_3d two_epoch_ring_3d epoch_throttle_3d \
  stale_arm_after_reset_3d reinject_load_heavy norelay_control_messages_long

# Measurements for make perf, in the form of NET_PERF_RUNS
NET_PERF_RUNS_EPOCH := epoch_switch_stall control_lane control_lane_norelay region_one_flit
NET_PERF_SIM_epoch_switch_stall := sim 2d 81 +test=epoch_switch
NET_PERF_SIM_control_lane := sim 2d 82 +test=control_messages
NET_PERF_SIM_control_lane_norelay := sim norelay 83 +test=control_messages
NET_PERF_SIM_region_one_flit := sim 2d 84 +test=region_one_flit +load_first=100 +load_step=50 +load_last=500
