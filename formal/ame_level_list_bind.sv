// List properties on the list harness
bind ame_level_list_formal ame_level_list_props #(
    .NumHandles(NumHandles),
    .NumLists  (NumLists)
) u_list_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .quiet_i     (quiet),
    .free_known_i(free_known),
    .head_i      (head_q),
    .tail_i      (tail_q),
    .count_i     (count_q),
    .placed_i    (placed_q),
    .extension_i (extension_q),
    .main_i      (main_q),
    .free_i      (free_mask),
    .next_i      (next_link),
    .prev_i      (prev_link),
    .body_i      (body)
);
