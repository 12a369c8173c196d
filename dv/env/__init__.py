"""Top-level verification environment."""
