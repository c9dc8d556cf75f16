# Gabardine-BF reference model
