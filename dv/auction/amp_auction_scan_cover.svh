  // rule that decided each crossed scan
  covergroup uncross_rule_cg with function sample (rule_e decided);
    rule: coverpoint decided {
      bins volume = {RULE_VOLUME};
      bins imbalance = {RULE_IMBALANCE};
      bins reference = {RULE_DISTANCE};
      bins lower_price = {RULE_PRICE};
    }
  endgroup

  uncross_rule_cg uncross_rule = new();
