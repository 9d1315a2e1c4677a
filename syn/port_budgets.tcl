set port_budgets [dict create]
