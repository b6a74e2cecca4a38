// Apply array idle monitor binding

bind hmd_apply hmd_apply_mon u_apply_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .array_issue(array_issue),
    .app_take   (app_take),
    .app_rec    (app_rec)
);
