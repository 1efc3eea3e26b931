s/^    mv_input_tile u_tile ($/    mv_ingress_tile #(\n        .Index(input_index)\n    ) u_tile (\n        .table_lookup      (lookup.store),\n        .table_cfg         (group_cfg.store),/
/^  mv_group_table u_group_table ($/,/^  );$/d
