-f rtl/dedicated.f
dv/model/zmb_flash_pkg.sv
dv/model/zmb_flash_model.sv
dv/campaign/tb_campaign_pkg.sv
dv/campaign/tb_dedicated_campaign.sv
