class ModelError(Exception):
    """The stimulus asks for something the specification leaves open."""
