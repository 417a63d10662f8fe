syn/trial/hl_ram_trial.v
