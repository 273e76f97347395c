// Order and credit checker in every input lane
bind kz_input_lane kz_input_lane_checker #(
  .Depth      (Depth),
  .WaitForTail(WaitForTail)
) u_order_checker (.*);
