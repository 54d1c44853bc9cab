// Ingress checker binding
bind hk_ing hk_ing_sva u_sva (.*);
