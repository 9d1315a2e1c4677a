bind sk_meter sk_meter_order #(
    .RULES(RULES),
    .LANES(LANES)
) u_meter_order (.*);
