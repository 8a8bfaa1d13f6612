// Adagrad state step rules port connections

    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .admit_i        (admit_i),
    .cmd_i          (cmd_i),
    .done_o         (done_o),
    .rate_o         (rate_o),
    .pick_m_q       (pick_m_q),
    .pick_poisoned_q(pick_poisoned_q)
