`verilator_config

// signals below the top that tests read or write through the hierarchy
public_flat_rw -module "sk_acl_top" -var "tree_mnt_req"
public_flat_rw -module "sk_acl_top" -var "tree_mnt_rsp"
public_flat_rw -module "sk_acl_top" -var "action_mnt_req"
public_flat_rw -module "sk_acl_top" -var "action_mnt_rsp"
public_flat_rw -module "sk_acl_top" -var "scrub_req"
public_flat_rw -module "sk_acl_top" -var "scrub_rsp"
public_flat_rw -module "sk_acl_top" -var "scrub_action_req"
public_flat_rw -module "sk_acl_top" -var "scrub_action_rsp"
public_flat_rw -module "sk_csr" -var "commit_refusals_r"
