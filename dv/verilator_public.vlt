`verilator_config

// signals below the top that tests read or write through the hierarchy
public_flat_rw -module "sk_acl_top" -var "mnt_cmd"
public_flat_rw -module "sk_lane" -var "o_mnt_status"
public_flat_rw -module "sk_acl_top" -var "scrub_cmd"
public_flat_rw -module "sk_acl_top" -var "scrub_ready"
public_flat_rw -module "sk_acl_top" -var "inj_arm"
public_flat_rw -module "sk_acl_top" -var "inj_taken"
public_flat_rw -module "sk_csr" -var "commit_refusals_r"
